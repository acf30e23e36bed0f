// Edge issue with the column scoreboard, the pipeline tags and the layer replay sequencer.
module dbd_ldpc_issue (
    clk,
    rst_n,
    dec_clear,
    dec_run,
    dec_layers,
    dec_last_pass,
    hd_valid,
    hd_col,
    hd_shift,
    hd_off,
    hd_eol,
    hd_last,
    hd_pop,
    is_fire,
    is_col,
    is_edge,
    is_chk_re,
    is_layer,
    is_bank,
    s1_valid,
    s1_first_occ,
    s1_synd,
    s1_shift,
    s1_col,
    s1_bank,
    s1_valid_lane,
    s1_first_lane,
    s1_shift_lane,
    s2_valid,
    s2_upd,
    s2_first,
    s2_last,
    s2_first_pass,
    s2_col,
    s2_shift,
    s2_edge,
    s2_fifo_addr,
    s2_upd_lane,
    s2_first_lane,
    s2_zero_r_lane,
    s2_pos_lane,
    s3_valid,
    s3_last_pass,
    s3_chk_we,
    s3_layer,
    s3_beta_lane,
    rp_re,
    rp_addr,
    rp_chk_re,
    rp_layer,
    rp1_valid,
    rp1_first,
    rp1_pos,
    wr_valid,
    wr_col,
    raw_stall
);

  `include "dbd_defs.vh"
  `include "dbd_ldpc_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire dec_clear;  // dispatch or stop, empties the pipeline
  input wire dec_run;
  input wire [DBD_LAYERS_W-1:0] dec_layers;
  input wire [LDPC_PASS_W-1:0] dec_last_pass;  // cap + 1, the read-only pass
  // matrix prefetch head
  input wire hd_valid;
  input wire [LDPC_COL_W-1:0] hd_col;
  input wire [LDPC_SHIFT_W-1:0] hd_shift;
  input wire [LDPC_OFF_W-1:0] hd_off;  // offset field, counts in the layer's last edge
  input wire hd_eol;
  input wire hd_last;
  output wire hd_pop;
  // stage 0
  output wire is_fire;
  output wire [LDPC_COL_W-1:0] is_col;
  output wire [LDPC_EDGE_AW-1:0] is_edge;
  output wire is_chk_re;
  output wire [LDPC_LAYER_AW-1:0] is_layer;
  output wire is_bank;
  // stage 1
  output reg s1_valid;
  output reg s1_first_occ;
  output reg s1_synd;
  output reg [LDPC_SHIFT_W-1:0] s1_shift;
  output reg [LDPC_COL_W-1:0] s1_col;
  output reg s1_bank;
  output reg [LDPC_CTRL_COPIES-1:0] s1_valid_lane;  // copies per lane group
  output reg [LDPC_CTRL_COPIES-1:0] s1_first_lane;
  output reg [LDPC_CTRL_COPIES*LDPC_SHIFT_W-1:0] s1_shift_lane;
  // stage 2
  output reg s2_valid;
  output reg s2_upd;
  output reg s2_first;
  output reg s2_last;
  output reg s2_first_pass;
  output reg [LDPC_COL_W-1:0] s2_col;
  output reg [LDPC_SHIFT_W-1:0] s2_shift;
  output reg [LDPC_EDGE_AW-1:0] s2_edge;
  output wire [LDPC_FIFO_AW-1:0] s2_fifo_addr;
  output reg [LDPC_CTRL_COPIES-1:0] s2_upd_lane;  // s2_valid and s2_upd, per lane group
  output reg [LDPC_CTRL_COPIES-1:0] s2_first_lane;
  output reg [LDPC_CTRL_COPIES-1:0] s2_zero_r_lane;
  output reg [LDPC_CTRL_COPIES*LDPC_POS_W-1:0] s2_pos_lane;
  // stage 3
  output reg s3_valid;
  output reg s3_last_pass;
  output wire s3_chk_we;
  output reg [LDPC_LAYER_AW-1:0] s3_layer;
  output reg [LDPC_CTRL_COPIES*LDPC_BETA_W-1:0] s3_beta_lane;  // offset of the edge, per lane group
  // replay
  output wire rp_re;
  output wire [LDPC_FIFO_AW-1:0] rp_addr;
  output wire rp_chk_re;
  output wire [LDPC_LAYER_AW-1:0] rp_layer;
  output reg [LDPC_CTRL_COPIES-1:0] rp1_valid;
  output reg [LDPC_CTRL_COPIES-1:0] rp1_first;
  output reg [LDPC_CTRL_COPIES*LDPC_POS_W-1:0] rp1_pos;
  input wire wr_valid;
  input wire [LDPC_COL_W-1:0] wr_col;
  output wire raw_stall;  // a read waits for a pending write

  localparam NCOL_SLOTS = 1 << LDPC_COL_W;
  localparam FIFO_CNT_W = LDPC_FIFO_AW + 1;

  // ISSUE COUNTERS
  reg [LDPC_PASS_W-1:0] pass;
  reg [LDPC_LAYER_AW-1:0] layer;
  reg [LDPC_POS_W-1:0] pos;
  reg [LDPC_EDGE_AW-1:0] edge_index;
  reg [NCOL_SLOTS-1:0] pending;
  reg [NCOL_SLOTS-1:0] seen;
  reg [FIFO_CNT_W-1:0] fifo_used;

  wire pass_upd = (pass < dec_last_pass);
  wire pass_synd = (pass == dec_last_pass);
  wire first_pass_edge = (layer == {LDPC_LAYER_AW{1'b0}}) && (pos == {LDPC_POS_W{1'b0}});
  wire fifo_room = (fifo_used < LDPC_FIFO_DEPTH[FIFO_CNT_W-1:0]);
  wire head_ready = dec_run & hd_valid & (pass_upd | pass_synd);
  wire col_pending = pending[hd_col];

  assign is_fire = head_ready & ~col_pending & (fifo_room | ~pass_upd);
  assign raw_stall = head_ready & col_pending;
  assign hd_pop = is_fire;
  assign is_col = hd_col;
  assign is_edge = edge_index;
  assign is_chk_re = is_fire & (pos == {LDPC_POS_W{1'b0}});
  assign is_layer = layer;
  assign is_bank = pass[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass       <= {{(LDPC_PASS_W - 1) {1'b0}}, 1'b1};
      layer      <= {LDPC_LAYER_AW{1'b0}};
      pos        <= {LDPC_POS_W{1'b0}};
      edge_index <= {LDPC_EDGE_AW{1'b0}};
    end else if (dec_clear) begin
      pass       <= {{(LDPC_PASS_W - 1) {1'b0}}, 1'b1};
      layer      <= {LDPC_LAYER_AW{1'b0}};
      pos        <= {LDPC_POS_W{1'b0}};
      edge_index <= {LDPC_EDGE_AW{1'b0}};
    end else if (is_fire) begin
      if (hd_last) begin
        pass       <= pass + 1'b1;
        layer      <= {LDPC_LAYER_AW{1'b0}};
        pos        <= {LDPC_POS_W{1'b0}};
        edge_index <= {LDPC_EDGE_AW{1'b0}};
      end else begin
        edge_index <= edge_index + 1'b1;
        if (hd_eol) begin
          layer <= layer + 1'b1;
          pos   <= {LDPC_POS_W{1'b0}};
        end else begin
          pos <= pos + 1'b1;
        end
      end
    end
  end

  // SCOREBOARD
  // A column is pending from its read in an update pass to its posterior write. Clearing
  // takes effect in the clock after the write, when the RAM returns the new value.
  wire [NCOL_SLOTS-1:0] col_onehot = {{(NCOL_SLOTS - 1) {1'b0}}, 1'b1} << hd_col;
  wire [NCOL_SLOTS-1:0] wr_onehot = {{(NCOL_SLOTS - 1) {1'b0}}, 1'b1} << wr_col;
  wire first_occ = first_pass_edge | ~seen[hd_col];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= {NCOL_SLOTS{1'b0}};
      seen    <= {NCOL_SLOTS{1'b0}};
    end else if (dec_clear) begin
      pending <= {NCOL_SLOTS{1'b0}};
      seen    <= {NCOL_SLOTS{1'b0}};
    end else begin
      pending <= (pending & ~(wr_valid ? wr_onehot : {NCOL_SLOTS{1'b0}}))
               | ((is_fire & pass_upd) ? col_onehot : {NCOL_SLOTS{1'b0}});
      if (is_fire) begin
        seen <= (first_pass_edge ? {NCOL_SLOTS{1'b0}} : seen) | col_onehot;
      end
    end
  end

  // PIPELINE TAGS
  reg s1_upd;
  reg s1_first;
  reg s1_last;
  reg s1_first_pass;
  reg s1_last_pass;
  reg s1_zero_r;
  reg [LDPC_POS_W-1:0] s1_pos;
  reg [LDPC_EDGE_AW-1:0] s1_edge;
  reg [LDPC_LAYER_AW-1:0] s1_layer;
  reg [LDPC_OFF_W-1:0] s1_off;
  reg [LDPC_OFF_W-1:0] s2_off;
  reg s2_last_pass;
  reg [LDPC_LAYER_AW-1:0] s2_layer;
  reg s3_upd;
  reg s3_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else if (dec_clear) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s1_valid <= is_fire;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always @(posedge clk) begin
    if (is_fire) begin
      s1_upd        <= pass_upd;
      s1_synd       <= pass_synd;
      s1_first      <= (pos == {LDPC_POS_W{1'b0}});
      s1_last       <= hd_eol;
      s1_first_pass <= first_pass_edge;
      s1_last_pass  <= hd_last;
      s1_first_occ  <= first_occ;
      s1_zero_r     <= (pass == {{(LDPC_PASS_W - 1) {1'b0}}, 1'b1});
      s1_pos        <= pos;
      s1_col        <= hd_col;
      s1_shift      <= hd_shift;
      s1_off        <= hd_off;
      s1_edge       <= edge_index;
      s1_layer      <= layer;
      s1_bank       <= pass[0];
    end
    if (s1_valid) begin
      s2_upd        <= s1_upd;
      s2_first      <= s1_first;
      s2_last       <= s1_last;
      s2_first_pass <= s1_first_pass;
      s2_last_pass  <= s1_last_pass;
      s2_col        <= s1_col;
      s2_shift      <= s1_shift;
      s2_off        <= s1_off;
      s2_edge       <= s1_edge;
      s2_layer      <= s1_layer;
    end
    if (s2_valid) begin
      s3_upd       <= s2_upd;
      s3_last      <= s2_last;
      s3_last_pass <= s2_last_pass;
      s3_layer     <= s2_layer;
    end
  end

  assign s3_chk_we = s3_valid & s3_upd & s3_last;

  // The lanes apply the offset of the layer's last edge when they form the new message at
  // s3_chk_we, so only that edge's copy is used. The field holds the offset minus 1.
  wire [LDPC_BETA_W-1:0] s2_beta = {{(LDPC_BETA_W - LDPC_OFF_W) {1'b0}}, s2_off} + 1'b1;

  // LAYER FIFO POINTERS
  reg [LDPC_FIFO_AW-1:0] wr_ptr;
  reg [LDPC_FIFO_AW-1:0] rd_ptr;
  reg [LDPC_FIFO_DEPTH-1:0] last_flag;
  wire s2_push = s2_valid & s2_upd;

  assign s2_fifo_addr = wr_ptr;

  always @(posedge clk) begin
    if (s2_push) begin
      last_flag[wr_ptr] <= s2_last;
    end
  end

  // REPLAY SEQUENCER
  // The check RAM has one read port. A replay yields it to the first read of a layer and starts
  // one clock later, so no read ever waits for a replay.
  reg rp_busy;
  reg [LDPC_POS_W-1:0] rp_pos;
  reg [LDPC_LAYER_AW-1:0] rp_layer_q;
  reg [DBD_LAYERS_W-1:0] layers_ready;

  wire rp_start = (layers_ready != {DBD_LAYERS_W{1'b0}}) & ~rp_busy & ~is_chk_re;
  wire rp_read = rp_start | rp_busy;
  wire rp_end = rp_read & last_flag[rd_ptr];
  wire [DBD_LAYERS_W-1:0] last_layer = dec_layers - 1'b1;

  assign rp_re = rp_read;
  assign rp_addr = rd_ptr;
  assign rp_chk_re = rp_start;
  assign rp_layer = rp_layer_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr       <= {LDPC_FIFO_AW{1'b0}};
      rd_ptr       <= {LDPC_FIFO_AW{1'b0}};
      fifo_used    <= {FIFO_CNT_W{1'b0}};
      rp_busy      <= 1'b0;
      rp_pos       <= {LDPC_POS_W{1'b0}};
      rp_layer_q   <= {LDPC_LAYER_AW{1'b0}};
      layers_ready <= {DBD_LAYERS_W{1'b0}};
    end else if (dec_clear) begin
      wr_ptr       <= {LDPC_FIFO_AW{1'b0}};
      rd_ptr       <= {LDPC_FIFO_AW{1'b0}};
      fifo_used    <= {FIFO_CNT_W{1'b0}};
      rp_busy      <= 1'b0;
      rp_pos       <= {LDPC_POS_W{1'b0}};
      rp_layer_q   <= {LDPC_LAYER_AW{1'b0}};
      layers_ready <= {DBD_LAYERS_W{1'b0}};
    end else begin
      if (s2_push) begin
        wr_ptr <= wr_ptr + 1'b1;
      end
      fifo_used    <= fifo_used + {{(FIFO_CNT_W - 1) {1'b0}}, is_fire & pass_upd}
                    - {{(FIFO_CNT_W - 1) {1'b0}}, rp_read};
      layers_ready <= layers_ready + {{(DBD_LAYERS_W - 1) {1'b0}}, s3_chk_we}
                    - {{(DBD_LAYERS_W - 1) {1'b0}}, rp_start};
      if (rp_read) begin
        rd_ptr  <= rd_ptr + 1'b1;
        rp_busy <= ~last_flag[rd_ptr];
        rp_pos  <= rp_start ? {{(LDPC_POS_W - 1) {1'b0}}, 1'b1} : rp_pos + 1'b1;
      end
      if (rp_end) begin
        rp_layer_q <= ({1'b0, rp_layer_q} == last_layer) ? {LDPC_LAYER_AW{1'b0}} : rp_layer_q + 1'b1;
      end
    end
  end

  // LANE GROUP COPIES
  // Every lane group gets its own copy of the stage and replay controls, because a single flop
  // would drive every bit of the rotation, the lane registers or the write-back registers. Each
  // copy has its own always block with keep, which stops Yosys from merging the copies again.
  genvar copy;
  generate
    for (copy = 0; copy < LDPC_CTRL_COPIES; copy = copy + 1) begin : g_copy
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          s1_valid_lane[copy] <= 1'b0;
          s2_upd_lane[copy]   <= 1'b0;
        end else begin
          s1_valid_lane[copy] <= is_fire && !dec_clear;
          s2_upd_lane[copy]   <= s1_valid && s1_upd && !dec_clear;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        if (is_fire) begin
          s1_first_lane[copy] <= (pos == {LDPC_POS_W{1'b0}});
          s1_shift_lane[copy*LDPC_SHIFT_W+:LDPC_SHIFT_W] <= hd_shift;
        end
        if (s1_valid) begin
          s2_first_lane[copy] <= s1_first;
          s2_zero_r_lane[copy] <= s1_zero_r;
          s2_pos_lane[copy*LDPC_POS_W+:LDPC_POS_W] <= s1_pos;
        end
        if (s2_valid) begin
          s3_beta_lane[copy*LDPC_BETA_W+:LDPC_BETA_W] <= s2_beta;
        end
      end

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rp1_valid[copy] <= 1'b0;
        end else begin
          rp1_valid[copy] <= rp_read && !dec_clear;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        if (rp_read) begin
          rp1_first[copy] <= rp_start;
          rp1_pos[copy*LDPC_POS_W+:LDPC_POS_W] <= rp_start ? {LDPC_POS_W{1'b0}} : rp_pos;
        end
      end
    end
  endgenerate

endmodule
