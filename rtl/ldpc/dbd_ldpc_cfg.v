// Matrix RAM, code directory and in-use counts behind the configuration bus.
module dbd_ldpc_cfg (
    clk,
    rst_n,
    cfg_addr,
    cfg_wdata,
    cfg_write,
    cfg_ldpc_valid,
    ldpc_cfg_ready,
    ldpc_cfg_rdata,
    ldpc_cfg_err,
    ldpc_dir,
    hdr_adm_valid,
    sch_adm_ready,
    hdr_adm_mc,
    hdr_code_pend,
    sch_code_rel_valid,
    sch_code_rel_id,
    fe_re,
    fe_addr,
    fe_gnt,
    fe_rdata
);

  `include "dbd_defs.vh"
  `include "dbd_ldpc_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [DBD_CFG_AW-1:0] cfg_addr;
  input wire [31:0] cfg_wdata;
  input wire cfg_write;
  input wire cfg_ldpc_valid;
  output reg ldpc_cfg_ready;
  output reg [31:0] ldpc_cfg_rdata;
  output reg ldpc_cfg_err;
  output wire [DBD_NCODE*DBD_DIR_W-1:0] ldpc_dir;
  input wire hdr_adm_valid;
  input wire sch_adm_ready;
  input wire [DBD_MC_W-1:0] hdr_adm_mc;
  input wire [DBD_NCODE-1:0] hdr_code_pend;
  input wire sch_code_rel_valid;
  input wire [DBD_CODE_W-1:0] sch_code_rel_id;
  // decoder port
  input wire fe_re;
  input wire [DBD_MTX_AW-1:0] fe_addr;
  output wire fe_gnt;
  output wire [DBD_MTX_W-1:0] fe_rdata;

  localparam END_W = LDPC_EDGES_W + 1;
  localparam DIR_ENTRY_AW = 2;

  localparam ST_IDLE = 2'd0;
  localparam ST_MREAD = 2'd1;
  localparam ST_ANSWER = 2'd2;

  genvar e;

  // DIRECTORY
  reg [  DBD_MTX_AW-1:0] dir_base  [0:DBD_NCODE-1];
  reg [DBD_LAYERS_W-1:0] dir_layers[0:DBD_NCODE-1];
  reg [  DBD_COLS_W-1:0] dir_cols  [0:DBD_NCODE-1];
  reg [  DBD_COLS_W-1:0] dir_kcols [0:DBD_NCODE-1];
  reg [LDPC_EDGES_W-1:0] dir_edges [0:DBD_NCODE-1];
  reg [  LDPC_USE_W-1:0] use_count [0:DBD_NCODE-1];

  generate
    for (e = 0; e < DBD_NCODE; e = e + 1) begin : g_dir_out
      assign ldpc_dir[e*DBD_DIR_W+:DBD_DIR_W] = {
        dir_kcols[e], dir_cols[e], dir_layers[e], dir_base[e]
      };
    end
  endgenerate

  // IN-USE COUNTS
  wire [DBD_CODE_W-1:0] adm_code = hdr_adm_mc[DBD_MC_CODE_LSB+:DBD_CODE_W];
  wire adm_fire = hdr_adm_valid & sch_adm_ready;
  wire [DBD_NCODE-1:0] use_inc;
  wire [DBD_NCODE-1:0] use_dec;
  wire [DBD_NCODE-1:0] held;

  generate
    for (e = 0; e < DBD_NCODE; e = e + 1) begin : g_use
      assign use_inc[e] = adm_fire & (adm_code == e);
      assign use_dec[e] = sch_code_rel_valid & (sch_code_rel_id == e);
      // An admission in the clock of a write already locks the code, and so does a header
      // waiting for admission with its copy of the entry (hdr_code_pend, in the refusals below).
      assign held[e]    = (use_count[e] != {LDPC_USE_W{1'b0}}) | use_inc[e];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          use_count[e] <= {LDPC_USE_W{1'b0}};
        end else if (use_inc[e] && !use_dec[e]) begin
          if (use_count[e] != {LDPC_USE_W{1'b1}}) begin
            use_count[e] <= use_count[e] + 1'b1;
          end
        end else if (use_dec[e] && !use_inc[e]) begin
          if (use_count[e] != {LDPC_USE_W{1'b0}}) begin
            use_count[e] <= use_count[e] - 1'b1;
          end
        end
      end
    end
  endgenerate

  // ACCESS DECODE
  reg [1:0] state;
  wire take = cfg_ldpc_valid & (state == ST_IDLE);
  wire in_matrix = (cfg_addr < LDPC_CFG_DIR_ADDR);
  wire in_dir = (cfg_addr >= LDPC_CFG_DIR_ADDR) && (cfg_addr < LDPC_CFG_DIR_ADDR + DBD_NCODE[13:0] * 14'd4);
  wire [DBD_CODE_W-1:0] dir_entry = cfg_addr[DIR_ENTRY_AW+:DBD_CODE_W];
  wire [DIR_ENTRY_AW-1:0] dir_word = cfg_addr[DIR_ENTRY_AW-1:0];
  wire [DBD_MTX_AW-1:0] mtx_addr = cfg_addr[DBD_MTX_AW-1:0];

  // matrix rows of each code
  wire [DBD_NCODE-1:0] row_in;

  generate
    for (e = 0; e < DBD_NCODE; e = e + 1) begin : g_hit
      wire [END_W-1:0] row_end = {{(END_W - DBD_MTX_AW) {1'b0}}, dir_base[e]} + {1'b0, dir_edges[e]};
      assign row_in[e] = (mtx_addr >= dir_base[e]) && ({{(END_W - DBD_MTX_AW) {1'b0}}, mtx_addr} < row_end);
    end
  endgenerate

  // REFUSALS
  // hdr_code_pend arrives late in the clock from the hdr pass decision, so every term without it
  // is kept apart and the pending codes gate the port and directory writes in the last gates.
  (* keep *) wire mtx_held_hit = cfg_write & (|(row_in & held));
  (* keep *) wire [DBD_NCODE-1:0] mtx_pend_rows = {DBD_NCODE{cfg_write}} & row_in;
  (* keep *) wire mtx_go_free = take & in_matrix & ~mtx_held_hit;
  (* keep *) wire dir_held_hit = cfg_write & (held[dir_entry] | (dir_word == LDPC_DIR_WORD_USE));
  (* keep *) wire dir_go_free = take & in_dir & cfg_write & ~dir_held_hit;
  wire mtx_pend_hit = |(mtx_pend_rows & hdr_code_pend);
  wire dir_pend_hit = cfg_write & hdr_code_pend[dir_entry];
  wire mtx_refused = mtx_held_hit | mtx_pend_hit;
  wire dir_refused = dir_held_hit | dir_pend_hit;
  wire mtx_go = mtx_go_free & ~mtx_pend_hit;
  wire dir_go = dir_go_free & ~hdr_code_pend[dir_entry];

  // MATRIX RAM
  // The configuration bus takes the port for one clock and the prefetch waits.
  wire [DBD_MTX_W-1:0] mtx_rdata;

  assign fe_gnt   = ~mtx_go;
  assign fe_rdata = mtx_rdata;

  dbd_ram_sp #(
      .DEPTH(1 << DBD_MTX_AW),
      .WIDTH(DBD_MTX_W),
      .AW   (DBD_MTX_AW)
  ) u_mtx (
      .clk      (clk),
      .ram_en   (mtx_go | fe_re),
      .ram_we   (mtx_go & cfg_write),
      .ram_addr (mtx_go ? mtx_addr : fe_addr),
      .ram_wdata(cfg_wdata[DBD_MTX_W-1:0]),
      .ram_rdata(mtx_rdata)
  );

  // DIRECTORY WRITE
  generate
    for (e = 0; e < DBD_NCODE; e = e + 1) begin : g_dir_reg
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dir_base[e]   <= {DBD_MTX_AW{1'b0}};
          dir_layers[e] <= {DBD_LAYERS_W{1'b0}};
          dir_cols[e]   <= {DBD_COLS_W{1'b0}};
          dir_kcols[e]  <= {DBD_COLS_W{1'b0}};
          dir_edges[e]  <= {LDPC_EDGES_W{1'b0}};
        end else if (dir_go && dir_entry == e) begin
          case (dir_word)
            LDPC_DIR_WORD_BASE: dir_base[e] <= cfg_wdata[DBD_MTX_AW-1:0];
            LDPC_DIR_WORD_SHAPE: begin
              dir_layers[e] <= cfg_wdata[DBD_LAYERS_W-1:0];
              dir_cols[e]   <= cfg_wdata[LDPC_SHAPE_COLS_LSB+:DBD_COLS_W];
              dir_kcols[e]  <= cfg_wdata[LDPC_SHAPE_KCOLS_LSB+:DBD_COLS_W];
            end
            LDPC_DIR_WORD_EDGES: dir_edges[e] <= cfg_wdata[LDPC_EDGES_W-1:0];
            default: ;
          endcase
        end
      end
    end
  endgenerate

  // DIRECTORY READ
  reg [31:0] dir_rdata;

  always @(*) begin
    dir_rdata = 32'd0;
    case (dir_word)
      LDPC_DIR_WORD_BASE: dir_rdata[DBD_MTX_AW-1:0] = dir_base[dir_entry];
      LDPC_DIR_WORD_SHAPE: begin
        dir_rdata[DBD_LAYERS_W-1:0] = dir_layers[dir_entry];
        dir_rdata[LDPC_SHAPE_COLS_LSB+:DBD_COLS_W] = dir_cols[dir_entry];
        dir_rdata[LDPC_SHAPE_KCOLS_LSB+:DBD_COLS_W] = dir_kcols[dir_entry];
      end
      LDPC_DIR_WORD_EDGES: dir_rdata[LDPC_EDGES_W-1:0] = dir_edges[dir_entry];
      default: dir_rdata[LDPC_USE_W-1:0] = use_count[dir_entry];
    endcase
  end

  // ANSWER
  // The answer is held off for the clock in which ready is seen, because valid is still high then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= ST_IDLE;
      ldpc_cfg_ready <= 1'b0;
      ldpc_cfg_rdata <= 32'd0;
      ldpc_cfg_err   <= 1'b0;
    end else begin
      ldpc_cfg_ready <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (take) begin
            if (in_matrix && !mtx_refused && !cfg_write) begin
              state <= ST_MREAD;
            end else begin
              state          <= ST_ANSWER;
              ldpc_cfg_ready <= 1'b1;
              ldpc_cfg_err   <= in_matrix ? mtx_refused : in_dir ? dir_refused : 1'b1;
              ldpc_cfg_rdata <= (in_dir && !cfg_write) ? dir_rdata : 32'd0;
            end
          end
        end
        ST_MREAD: begin
          state          <= ST_ANSWER;
          ldpc_cfg_ready <= 1'b1;
          ldpc_cfg_err   <= 1'b0;
          ldpc_cfg_rdata <= {{(32 - DBD_MTX_W) {1'b0}}, mtx_rdata};
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
