// Dispatch, channel load, stop decision, write-back with CRC, and the done report.
module dbd_ldpc_ctrl (
    clk,
    rst_n,
    sch_dec_valid,
    ldpc_dec_ready,
    sch_dec_desc,
    sch_dec_dir,
    sch_dec_icap,
    ldpc_rd_req,
    sch_ldpc_rgnt,
    ldpc_rd_word,
    sch_ldpc_rvalid,
    sch_ldpc_rdata,
    ldpc_wr_req,
    sch_ldpc_wgnt,
    ldpc_wr_word,
    ldpc_wr_data,
    ldpc_done_valid,
    ldpc_done_desc,
    ldpc_done_iters,
    ldpc_done_clocks,
    ldpc_done_synd_ok,
    ldpc_done_crc_ok,
    dec_start,
    dec_stop,
    dec_run,
    dec_base,
    dec_layers,
    dec_last_pass,
    ld_we,
    ld_col,
    ld_llr,
    pass_done,
    pass_zero,
    wb_act,
    wb_re,
    wb_col,
    wb_bank,
    wb_data
);

  `include "dbd_defs.vh"
  `include "dbd_ldpc_defs.vh"

  input wire clk;
  input wire rst_n;
  // dispatch
  input wire sch_dec_valid;
  output wire ldpc_dec_ready;
  input wire [DBD_DESC_W-1:0] sch_dec_desc;
  input wire [DBD_DIR_W-1:0] sch_dec_dir;
  input wire [DBD_ITER_W-1:0] sch_dec_icap;
  // LLR buffer
  output reg ldpc_rd_req;
  input wire sch_ldpc_rgnt;
  output reg [DBD_CW_WORD_W-1:0] ldpc_rd_word;
  input wire sch_ldpc_rvalid;
  input wire [DBD_WORD_W-1:0] sch_ldpc_rdata;
  output reg ldpc_wr_req;
  input wire sch_ldpc_wgnt;
  output reg [DBD_CW_WORD_W-1:0] ldpc_wr_word;
  output reg [DBD_WORD_W-1:0] ldpc_wr_data;
  // report
  output reg ldpc_done_valid;
  output reg [DBD_DESC_W-1:0] ldpc_done_desc;
  output reg [DBD_ITER_W-1:0] ldpc_done_iters;
  output reg [DBD_DCLK_W-1:0] ldpc_done_clocks;
  output reg ldpc_done_synd_ok;
  output reg ldpc_done_crc_ok;
  // decoder
  output wire dec_start;
  output wire dec_stop;
  output wire dec_run;
  output wire [DBD_MTX_AW-1:0] dec_base;
  output wire [DBD_LAYERS_W-1:0] dec_layers;
  output wire [LDPC_PASS_W-1:0] dec_last_pass;
  output wire ld_we;
  output reg [LDPC_COL_W-1:0] ld_col;
  output wire [LDPC_LLR_ROW_W-1:0] ld_llr;
  input wire pass_done;
  input wire pass_zero;
  output wire wb_act;
  output wire wb_re;
  output wire [LDPC_COL_W-1:0] wb_col;
  output wire wb_bank;
  input wire [LDPC_LANES-1:0] wb_data;

  localparam ST_IDLE = 2'd0;
  localparam ST_LOAD = 2'd1;
  localparam ST_DECODE = 2'd2;
  localparam ST_WRITE = 2'd3;

  localparam SLOT_W = 3;
  localparam CRC_BIT_W = $clog2(LDPC_CRC_W);

  // CRC-16 OVER 64 BITS, BIT 0 FIRST
  function [LDPC_CRC_W-1:0] crc_step;
    input [LDPC_CRC_W-1:0] crc_in;
    input [LDPC_LANES-1:0] bits;
    integer b;
    reg [LDPC_CRC_W-1:0] lfsr;
    reg feedback;
    begin
      lfsr = crc_in;
      for (b = 0; b < LDPC_LANES; b = b + 1) begin
        feedback = lfsr[LDPC_CRC_W-1] ^ bits[b];
        lfsr = {lfsr[LDPC_CRC_W-2:0], 1'b0} ^ (feedback ? LDPC_CRC_POLY : {LDPC_CRC_W{1'b0}});
      end
      crc_step = lfsr;
    end
  endfunction

  // The step is linear, so each CRC bit is the XOR of the old CRC and data bits that these masks
  // select. One balanced XOR per bit is far shallower than 64 chained steps.
  function [LDPC_CRC_W-1:0] crc_state_mask;
    input [CRC_BIT_W-1:0] out_bit;
    integer j;
    reg [LDPC_CRC_W-1:0] column;
    reg [LDPC_CRC_W-1:0] mask;
    begin
      for (j = 0; j < LDPC_CRC_W; j = j + 1) begin
        column  = crc_step({{(LDPC_CRC_W - 1) {1'b0}}, 1'b1} << j, {LDPC_LANES{1'b0}});
        mask[j] = column[out_bit];
      end
      crc_state_mask = mask;
    end
  endfunction

  function [LDPC_LANES-1:0] crc_data_mask;
    input [CRC_BIT_W-1:0] out_bit;
    integer j;
    reg [LDPC_CRC_W-1:0] column;
    reg [LDPC_LANES-1:0] mask;
    begin
      for (j = 0; j < LDPC_LANES; j = j + 1) begin
        column  = crc_step({LDPC_CRC_W{1'b0}}, {{(LDPC_LANES - 1) {1'b0}}, 1'b1} << j);
        mask[j] = column[out_bit];
      end
      crc_data_mask = mask;
    end
  endfunction

  // DISPATCH
  reg [1:0] state;
  reg [DBD_DESC_W-1:0] desc;
  reg [DBD_MTX_AW-1:0] base;
  reg [DBD_LAYERS_W-1:0] layers;
  reg [DBD_COLS_W-1:0] cols;
  reg [DBD_COLS_W-1:0] kcols;
  reg [DBD_ITER_W-1:0] icap;
  reg [DBD_DCLK_W-1:0] clocks;

  wire dispatch = sch_dec_valid & (state == ST_IDLE);

  assign ldpc_dec_ready = (state == ST_IDLE);
  assign dec_start = dispatch;
  // The prefetch starts in the dispatch clock, before the fields are registered.
  assign dec_base = dispatch ? sch_dec_dir[DBD_DIR_BASE_LSB+:DBD_MTX_AW] : base;
  assign dec_layers = layers;
  assign dec_last_pass = {1'b0, icap} + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc   <= {DBD_DESC_W{1'b0}};
      base   <= {DBD_MTX_AW{1'b0}};
      layers <= {DBD_LAYERS_W{1'b0}};
      cols   <= {DBD_COLS_W{1'b0}};
      kcols  <= {DBD_COLS_W{1'b0}};
      icap   <= {DBD_ITER_W{1'b0}};
    end else if (dispatch) begin
      desc <= sch_dec_desc;
      base <= sch_dec_dir[DBD_DIR_BASE_LSB+:DBD_MTX_AW];
      layers <= sch_dec_dir[DBD_DIR_LAYERS_LSB+:DBD_LAYERS_W];
      cols <= sch_dec_dir[DBD_DIR_COLS_LSB+:DBD_COLS_W];
      kcols <= sch_dec_dir[DBD_DIR_KCOLS_LSB+:DBD_COLS_W];
      icap   <= (sch_dec_icap == {DBD_ITER_W{1'b0}}) ? {{(DBD_ITER_W - 1) {1'b0}}, 1'b1} : sch_dec_icap;
    end
  end

  // The dispatch clock counts as the first clock.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clocks <= {DBD_DCLK_W{1'b0}};
    end else if (dispatch) begin
      clocks <= {{(DBD_DCLK_W - 1) {1'b0}}, 1'b1};
    end else if (clocks != {DBD_DCLK_W{1'b1}}) begin
      clocks <= clocks + 1'b1;
    end
  end

  // CHANNEL LOAD
  wire [DBD_CW_WORD_W-1:0] last_word = cols - 1'b1;
  wire load_end = ld_we & (ld_col == last_word[LDPC_COL_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldpc_rd_req  <= 1'b0;
      ldpc_rd_word <= {DBD_CW_WORD_W{1'b0}};
    end else if (dispatch) begin
      ldpc_rd_req  <= 1'b1;
      ldpc_rd_word <= {DBD_CW_WORD_W{1'b0}};
    end else if (ldpc_rd_req && sch_ldpc_rgnt) begin
      if (ldpc_rd_word == last_word) begin
        ldpc_rd_req <= 1'b0;
      end else begin
        ldpc_rd_word <= ldpc_rd_word + 1'b1;
      end
    end
  end

  // The buffer port registers its read data, so a word goes to the posterior RAM in the clock
  // it arrives.
  assign ld_we  = sch_ldpc_rvalid & (state == ST_LOAD);
  assign ld_llr = sch_ldpc_rdata[LDPC_LLR_ROW_W-1:0];

  // reduced layout size only
  generate
    if (LDPC_LLR_ROW_W < DBD_WORD_W) begin : g_narrow_load
      wire unused_rdata = ^sch_ldpc_rdata[DBD_WORD_W-1:LDPC_LLR_ROW_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_col <= {LDPC_COL_W{1'b0}};
    end else if (dispatch) begin
      ld_col <= {LDPC_COL_W{1'b0}};
    end else if (ld_we) begin
      ld_col <= ld_col + 1'b1;
    end
  end

  // STOP DECISION
  // The decision on pass p checks the hard decisions of iteration p - 1. Pass cap + 1 only reads.
  reg [LDPC_PASS_W-1:0] pass_count;
  reg out_bank;
  reg [DBD_ITER_W-1:0] iters;
  reg synd_ok;
  wire [LDPC_PASS_W-1:0] pass_num = pass_count + 1'b1;
  wire stop_zero = (state == ST_DECODE) & pass_done & pass_zero;
  wire stop_cap = (state == ST_DECODE) & pass_done & ~pass_zero & (pass_num == dec_last_pass);
  wire no_layers = (layers == {DBD_LAYERS_W{1'b0}});

  assign dec_stop = stop_zero | stop_cap;
  assign dec_run  = (state == ST_DECODE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_count <= {LDPC_PASS_W{1'b0}};
      out_bank   <= 1'b0;
      iters      <= {DBD_ITER_W{1'b0}};
      synd_ok    <= 1'b0;
    end else if (dispatch) begin
      pass_count <= {LDPC_PASS_W{1'b0}};
      out_bank   <= 1'b0;
      iters      <= {DBD_ITER_W{1'b0}};
      synd_ok    <= 1'b1;
    end else if (dec_stop) begin
      out_bank <= pass_num[0];
      iters    <= stop_zero ? pass_count[DBD_ITER_W-1:0] : icap;
      synd_ok  <= stop_zero;
    end else if ((state == ST_DECODE) && pass_done) begin
      pass_count <= pass_num;
    end
  end

  // WRITE-BACK
  reg [LDPC_COL_W-1:0] wb_next;
  reg [SLOT_W-1:0] wb_slot;
  reg [DBD_CW_WORD_W-1:0] wb_word;
  reg rd_valid;
  reg rd_done;
  reg [SLOT_W-1:0] rd_slot;
  reg [DBD_CW_WORD_W-1:0] rd_word;
  reg [LDPC_WB_ROW_W-1:0] assembly;
  reg rd_last;
  reg [LDPC_CRC_W-1:0] crc;
  reg wr_is_last;
  wire wb_last_col = (wb_next == kcols - 1'b1);
  wire wb_done_word = (wb_slot == LDPC_WB_COLS[SLOT_W-1:0] - 1'b1) | wb_last_col;
  wire wb_more = (state == ST_WRITE) & (wb_next < kcols);

  // A read that completes a word loads the write registers in the next clock, so it goes only
  // when the request will be low then. A completed word still in the read pipeline raises the
  // request a clock late and holds the read too, whatever the grant.
  wire wb_wr_free = ~(rd_valid & rd_done) & (~ldpc_wr_req | sch_ldpc_wgnt);

  assign wb_act  = (state == ST_WRITE);
  assign wb_re   = wb_more & (~wb_done_word | wb_wr_free);
  assign wb_col  = wb_next;
  assign wb_bank = out_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_next  <= {LDPC_COL_W{1'b0}};
      wb_slot  <= {SLOT_W{1'b0}};
      wb_word  <= {DBD_CW_WORD_W{1'b0}};
      rd_valid <= 1'b0;
    end else if (dec_stop || (state == ST_LOAD && load_end)) begin
      wb_next  <= {LDPC_COL_W{1'b0}};
      wb_slot  <= {SLOT_W{1'b0}};
      wb_word  <= {DBD_CW_WORD_W{1'b0}};
      rd_valid <= 1'b0;
    end else begin
      rd_valid <= wb_re;
      if (wb_re) begin
        wb_next <= wb_next + 1'b1;
        if (wb_done_word) begin
          wb_slot <= {SLOT_W{1'b0}};
          wb_word <= wb_word + 1'b1;
        end else begin
          wb_slot <= wb_slot + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (wb_re) begin
      rd_done <= wb_done_word;
      rd_last <= wb_last_col;
      rd_slot <= wb_slot;
      rd_word <= wb_word;
    end
  end

  // assembly and CRC
  reg [LDPC_WB_ROW_W-1:0] word_next;
  integer s;

  always @(*) begin
    word_next = assembly;
    for (s = 0; s < LDPC_WB_COLS; s = s + 1) begin
      if (rd_slot == s[SLOT_W-1:0]) begin
        word_next[s*LDPC_LANES+:LDPC_LANES] = wb_data;
      end else if ((rd_slot == {SLOT_W{1'b0}}) || (s[SLOT_W-1:0] > rd_slot)) begin
        word_next[s*LDPC_LANES+:LDPC_LANES] = {LDPC_LANES{1'b0}};
      end
    end
  end

  wire [LDPC_CRC_W-1:0] crc_next;

  genvar crc_bit;
  generate
    for (crc_bit = 0; crc_bit < LDPC_CRC_W; crc_bit = crc_bit + 1) begin : g_crc
      localparam [LDPC_CRC_W-1:0] STATE_MASK = crc_state_mask(crc_bit);
      localparam [LDPC_LANES-1:0] DATA_MASK = crc_data_mask(crc_bit);

      assign crc_next[crc_bit] = (^(crc & STATE_MASK)) ^ (^(wb_data & DATA_MASK));
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc <= LDPC_CRC_INIT;
    end else if (dec_stop || (state == ST_LOAD && load_end)) begin
      crc <= LDPC_CRC_INIT;
    end else if (rd_valid) begin
      crc <= crc_next;
    end
  end

  always @(posedge clk) begin
    if (rd_valid && rd_done) begin
      ldpc_wr_word <= rd_word;
      wr_is_last   <= rd_last;
    end
  end

  // Each column slot of the word loads on its own copy of rd_valid and rd_done, because one
  // flop would drive every bit of the assembly and output registers. keep on the separate always
  // blocks stops Yosys from merging the copies.
  reg [LDPC_WB_COLS-1:0] rd_valid_slot;
  reg [LDPC_WB_COLS-1:0] rd_done_slot;

  genvar slot;
  generate
    for (slot = 0; slot < LDPC_WB_COLS; slot = slot + 1) begin : g_slot
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_valid_slot[slot] <= 1'b0;
        end else if (dec_stop || (state == ST_LOAD && load_end)) begin
          rd_valid_slot[slot] <= 1'b0;
        end else begin
          rd_valid_slot[slot] <= wb_re;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        if (wb_re) begin
          rd_done_slot[slot] <= wb_done_word;
        end
      end

      always @(posedge clk) begin
        if (rd_valid_slot[slot]) begin
          assembly[slot*LDPC_LANES+:LDPC_LANES] <= word_next[slot*LDPC_LANES+:LDPC_LANES];
        end
        if (rd_valid_slot[slot] && rd_done_slot[slot]) begin
          ldpc_wr_data[slot*LDPC_LANES+:LDPC_LANES] <= word_next[slot*LDPC_LANES+:LDPC_LANES];
        end
      end
    end

    // reduced layout size only
    if (LDPC_WB_ROW_W < DBD_WORD_W) begin : g_narrow_write
      always @(posedge clk) begin
        ldpc_wr_data[DBD_WORD_W-1:LDPC_WB_ROW_W] <= {(DBD_WORD_W - LDPC_WB_ROW_W) {1'b0}};
      end
    end
  endgenerate

  wire wr_last = ldpc_wr_req & sch_ldpc_wgnt & wr_is_last;
  wire wb_empty = (kcols == {DBD_COLS_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldpc_wr_req <= 1'b0;
    end else begin
      if (rd_valid && rd_done) begin
        ldpc_wr_req <= 1'b1;
      end else if (sch_ldpc_wgnt) begin
        ldpc_wr_req <= 1'b0;
      end
    end
  end

  // STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE:   if (dispatch) state <= ST_LOAD;
        ST_LOAD:   if (load_end) state <= no_layers ? ST_WRITE : ST_DECODE;
        ST_DECODE: if (dec_stop) state <= ST_WRITE;
        default:   if (wr_last || wb_empty) state <= ST_IDLE;
      endcase
    end
  end

  // REPORT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldpc_done_valid   <= 1'b0;
      ldpc_done_desc    <= {DBD_DESC_W{1'b0}};
      ldpc_done_iters   <= {DBD_ITER_W{1'b0}};
      ldpc_done_clocks  <= {DBD_DCLK_W{1'b0}};
      ldpc_done_synd_ok <= 1'b0;
      ldpc_done_crc_ok  <= 1'b0;
    end else begin
      ldpc_done_valid <= (state == ST_WRITE) & (wr_last | wb_empty);
      if ((state == ST_WRITE) && (wr_last || wb_empty)) begin
        ldpc_done_desc    <= desc;
        ldpc_done_iters   <= iters;
        ldpc_done_clocks  <= (clocks == {DBD_DCLK_W{1'b1}}) ? clocks : clocks + 1'b1;
        ldpc_done_synd_ok <= synd_ok;
        ldpc_done_crc_ok  <= (crc == {LDPC_CRC_W{1'b0}});
      end
    end
  end

endmodule
