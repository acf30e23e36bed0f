// Decoder datapath: posterior, check, sign and layer FIFO RAMs, rotators and the 64 lanes.
module dbd_ldpc_core (
    clk,
    rst_n,
    ld_we,
    ld_col,
    ld_llr,
    is_fire,
    is_col,
    is_edge,
    is_chk_re,
    is_layer,
    s1_valid_lane,
    s1_first_lane,
    s1_shift_lane,
    s2_upd,
    s2_upd_lane,
    s2_first_lane,
    s2_zero_r_lane,
    s2_pos_lane,
    s2_col,
    s2_shift,
    s2_edge,
    s2_fifo_addr,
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
    post_sign,
    wr_valid,
    wr_col
);

  `include "dbd_defs.vh"
  `include "dbd_ldpc_defs.vh"

  input wire clk;
  input wire rst_n;
  // channel load
  input wire ld_we;
  input wire [LDPC_COL_W-1:0] ld_col;
  input wire [LDPC_LLR_ROW_W-1:0] ld_llr;
  // issue, stage 0
  input wire is_fire;
  input wire [LDPC_COL_W-1:0] is_col;
  input wire [LDPC_EDGE_AW-1:0] is_edge;
  input wire is_chk_re;
  input wire [LDPC_LAYER_AW-1:0] is_layer;
  // stage 1
  input wire [LDPC_CTRL_COPIES-1:0] s1_valid_lane;  // one copy per lane group
  input wire [LDPC_CTRL_COPIES-1:0] s1_first_lane;
  input wire [LDPC_CTRL_COPIES*LDPC_SHIFT_W-1:0] s1_shift_lane;
  // stage 2
  input wire s2_upd;
  input wire [LDPC_CTRL_COPIES-1:0] s2_upd_lane;
  input wire [LDPC_CTRL_COPIES-1:0] s2_first_lane;
  input wire [LDPC_CTRL_COPIES-1:0] s2_zero_r_lane;
  input wire [LDPC_CTRL_COPIES*LDPC_POS_W-1:0] s2_pos_lane;
  input wire [LDPC_COL_W-1:0] s2_col;
  input wire [LDPC_SHIFT_W-1:0] s2_shift;
  input wire [LDPC_EDGE_AW-1:0] s2_edge;
  input wire [LDPC_FIFO_AW-1:0] s2_fifo_addr;
  // stage 3
  input wire s3_chk_we;
  input wire [LDPC_LAYER_AW-1:0] s3_layer;
  input wire [LDPC_CTRL_COPIES*LDPC_BETA_W-1:0] s3_beta_lane;  // one copy per lane group
  // replay
  input wire rp_re;
  input wire [LDPC_FIFO_AW-1:0] rp_addr;
  input wire rp_chk_re;
  input wire [LDPC_LAYER_AW-1:0] rp_layer;
  input wire [LDPC_CTRL_COPIES-1:0] rp1_valid;  // one copy per lane group
  input wire [LDPC_CTRL_COPIES-1:0] rp1_first;
  input wire [LDPC_CTRL_COPIES*LDPC_POS_W-1:0] rp1_pos;
  // results
  output wire [LDPC_LANES-1:0] post_sign;  // stage 1, natural order
  output reg wr_valid;
  output reg [LDPC_COL_W-1:0] wr_col;

  localparam POST_AW = 7;

  genvar i;

  // POSTERIOR RAM
  wire [LDPC_POST_ROW_W-1:0] post_rdata;
  wire [LDPC_POST_ROW_W-1:0] ld_post;
  wire [LDPC_POST_ROW_W-1:0] wr_post;  // lane order
  wire [LDPC_POST_ROW_W-1:0] wr_post_nat;
  reg [LDPC_EDGE_AW-1:0] wr_edge;
  reg [LDPC_LANES-1:0] wr_sign;

  generate
    for (i = 0; i < LDPC_LANES; i = i + 1) begin : g_ext
      assign ld_post[i*LDPC_POST_W+:LDPC_POST_W] = {
        {(LDPC_POST_W - LDPC_CH_W) {ld_llr[i*LDPC_CH_W+LDPC_CH_W-1]}},
        ld_llr[i*LDPC_CH_W+:LDPC_CH_W]
      };
      assign post_sign[i] = post_rdata[i*LDPC_POST_W+LDPC_POST_W-1];
    end
  endgenerate

  dbd_ram_1r1w #(
      .DEPTH(LDPC_MAX_COLS),
      .WIDTH(LDPC_POST_ROW_W),
      .AW   (POST_AW)
  ) u_post (
      .clk      (clk),
      .ram_re   (is_fire),
      .ram_raddr(is_col),
      .ram_rdata(post_rdata),
      .ram_we   (ld_we | wr_valid),
      .ram_waddr(ld_we ? ld_col : wr_col),
      .ram_wdata(ld_we ? ld_post : wr_post_nat)
  );

  // EDGE SIGN RAM
  wire [LDPC_LANES-1:0] sign_rdata;

  dbd_ram_1r1w #(
      .DEPTH(LDPC_MAX_EDGES),
      .WIDTH(LDPC_LANES),
      .AW   (LDPC_EDGE_AW)
  ) u_sign (
      .clk      (clk),
      .ram_re   (is_fire),
      .ram_raddr(is_edge),
      .ram_rdata(sign_rdata),
      .ram_we   (wr_valid),
      .ram_waddr(wr_edge),
      .ram_wdata(wr_sign)
  );

  // CHECK RAM
  wire [LDPC_CHK_ROW_W-1:0] chk_rdata;
  wire [LDPC_CHK_ROW_W-1:0] new_msg;

  dbd_ram_1r1w #(
      .DEPTH(LDPC_MAX_LAYERS),
      .WIDTH(LDPC_CHK_ROW_W),
      .AW   (LDPC_LAYER_AW)
  ) u_chk (
      .clk      (clk),
      .ram_re   (is_chk_re | rp_chk_re),
      .ram_raddr(is_chk_re ? is_layer : rp_layer),
      .ram_rdata(chk_rdata),
      .ram_we   (s3_chk_we),
      .ram_waddr(s3_layer),
      .ram_wdata(new_msg)
  );

  // READ SIDE, STAGE 1
  wire [LDPC_POST_ROW_W-1:0] rot_post;
  reg [LDPC_POST_ROW_W-1:0] s2_post;
  reg [LDPC_LANES-1:0] s2_sign;
  reg [LDPC_CHK_ROW_W-1:0] old_msg;

  dbd_ldpc_rotate #(
      .ELEM_W    (LDPC_POST_W),
      .NELEM     (LDPC_LANES),
      .SEL_COPIES(LDPC_CTRL_COPIES)
  ) u_rot_read (
      .rot_in   (post_rdata),
      .rot_shift(s1_shift_lane),
      .rot_out  (rot_post)
  );

  // Data registers carry no control state and load on every valid edge.
  generate
    for (i = 0; i < LDPC_LANES; i = i + 1) begin : g_read
      localparam GROUP = i / LDPC_CTRL_GROUP;

      always @(posedge clk) begin
        if (s1_valid_lane[GROUP]) begin
          s2_post[i*LDPC_POST_W+:LDPC_POST_W] <= rot_post[i*LDPC_POST_W+:LDPC_POST_W];
          s2_sign[i] <= sign_rdata[i];
        end
        if (s1_valid_lane[GROUP] && s1_first_lane[GROUP]) begin
          old_msg[i*LDPC_CHK_LANE_W+:LDPC_CHK_LANE_W] <= chk_rdata[i*LDPC_CHK_LANE_W+:LDPC_CHK_LANE_W];
        end
      end
    end
  endgenerate

  // LANES
  wire [LDPC_Q_ROW_W-1:0] lane_q;
  wire [LDPC_FIFO_W-1:0] fifo_rdata;
  wire [LDPC_CHK_ROW_W-1:0] rp_msg;
  reg [LDPC_CHK_ROW_W-1:0] rp_msg_q;
  wire [LDPC_LANES-1:0] rp_sign;

  generate
    for (i = 0; i < LDPC_LANES; i = i + 1) begin : g_lane
      localparam GROUP = i / LDPC_CTRL_GROUP;

      assign rp_msg[i*LDPC_CHK_LANE_W+:LDPC_CHK_LANE_W] = rp1_first[GROUP]
          ? chk_rdata[i*LDPC_CHK_LANE_W+:LDPC_CHK_LANE_W]
          : rp_msg_q[i*LDPC_CHK_LANE_W+:LDPC_CHK_LANE_W];

      dbd_ldpc_lane u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .lane_upd     (s2_upd_lane[GROUP]),
          .lane_first   (s2_first_lane[GROUP]),
          .lane_zero_r  (s2_zero_r_lane[GROUP]),
          .lane_pos     (s2_pos_lane[GROUP*LDPC_POS_W+:LDPC_POS_W]),
          .lane_post    (s2_post[i*LDPC_POST_W+:LDPC_POST_W]),
          .lane_old_sign(s2_sign[i]),
          .lane_old_msg (old_msg[i*LDPC_CHK_LANE_W+:LDPC_CHK_LANE_W]),
          .lane_q       (lane_q[i*LDPC_Q_W+:LDPC_Q_W]),
          .lane_beta    (s3_beta_lane[GROUP*LDPC_BETA_W+:LDPC_BETA_W]),
          .lane_new_msg (new_msg[i*LDPC_CHK_LANE_W+:LDPC_CHK_LANE_W]),
          .lane_rp_q    (fifo_rdata[i*LDPC_Q_W+:LDPC_Q_W]),
          .lane_rp_pos  (rp1_pos[GROUP*LDPC_POS_W+:LDPC_POS_W]),
          .lane_rp_msg  (rp_msg[i*LDPC_CHK_LANE_W+:LDPC_CHK_LANE_W]),
          .lane_rp_sign (rp_sign[i]),
          .lane_wr_load (rp1_valid[GROUP]),
          .lane_wr_post (wr_post[i*LDPC_POST_W+:LDPC_POST_W])
      );
    end
  endgenerate

  // LAYER FIFO
  dbd_ram_1r1w #(
      .DEPTH(LDPC_FIFO_DEPTH),
      .WIDTH(LDPC_FIFO_W),
      .AW   (LDPC_FIFO_AW)
  ) u_fifo (
      .clk      (clk),
      .ram_re   (rp_re),
      .ram_raddr(rp_addr),
      .ram_rdata(fifo_rdata),
      .ram_we   (s2_upd),
      .ram_waddr(s2_fifo_addr),
      .ram_wdata({s2_edge, s2_col, s2_shift, lane_q})
  );

  // REPLAY
  // Each lane group loads on its own copy of the replay controls. The lanes finish the new
  // posterior in the write stage, in lane order, and it is rotated back there on its way into
  // the RAM's write buffer, because the check RAM read leaves no room for either in the replay
  // clock.
  wire [LDPC_SHIFT_W-1:0] rp_shift = fifo_rdata[LDPC_FIFO_SHIFT_LSB+:LDPC_SHIFT_W];
  wire [LDPC_SHIFT_W-1:0] rp_unshift = {LDPC_SHIFT_W{1'b0}} - rp_shift;
  reg [LDPC_CTRL_COPIES*LDPC_SHIFT_W-1:0] wr_unshift_lane;

  generate
    for (i = 0; i < LDPC_LANES; i = i + 1) begin : g_write
      localparam GROUP = i / LDPC_CTRL_GROUP;

      always @(posedge clk) begin
        if (rp1_valid[GROUP]) begin
          wr_sign[i] <= rp_sign[i];
        end
        if (rp1_valid[GROUP] && rp1_first[GROUP]) begin
          rp_msg_q[i*LDPC_CHK_LANE_W+:LDPC_CHK_LANE_W] <= chk_rdata[i*LDPC_CHK_LANE_W+:LDPC_CHK_LANE_W];
        end
      end
    end

    for (i = 0; i < LDPC_CTRL_COPIES; i = i + 1) begin : g_unshift
      (* keep *)
      always @(posedge clk) begin
        if (rp1_valid[i]) begin
          wr_unshift_lane[i*LDPC_SHIFT_W+:LDPC_SHIFT_W] <= rp_unshift;
        end
      end
    end
  endgenerate

  // WRITE, INVERSE ROTATION
  dbd_ldpc_rotate #(
      .ELEM_W    (LDPC_POST_W),
      .NELEM     (LDPC_LANES),
      .SEL_COPIES(LDPC_CTRL_COPIES)
  ) u_rot_write (
      .rot_in   (wr_post),
      .rot_shift(wr_unshift_lane),
      .rot_out  (wr_post_nat)
  );

  always @(posedge clk) begin
    if (rp1_valid[0]) begin
      wr_col  <= fifo_rdata[LDPC_FIFO_COL_LSB+:LDPC_COL_W];
      wr_edge <= fifo_rdata[LDPC_FIFO_EDGE_LSB+:LDPC_EDGE_AW];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= rp1_valid[0];
    end
  end

endmodule
