// One check row of the layer: min-sum update on the read side and message add on the replay side.
module dbd_ldpc_lane (
    clk,
    rst_n,
    lane_upd,
    lane_first,
    lane_zero_r,
    lane_pos,
    lane_post,
    lane_old_sign,
    lane_old_msg,
    lane_q,
    lane_beta,
    lane_new_msg,
    lane_rp_q,
    lane_rp_pos,
    lane_rp_msg,
    lane_rp_sign,
    lane_wr_load,
    lane_wr_post
);

  `include "dbd_defs.vh"
  `include "dbd_ldpc_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire lane_upd;  // update an edge of the current layer
  input wire lane_first;  // first edge of the layer
  input wire lane_zero_r;  // first iteration, old messages are zero
  input wire [LDPC_POS_W-1:0] lane_pos;
  input wire [LDPC_POST_W-1:0] lane_post;
  input wire lane_old_sign;
  input wire [LDPC_CHK_LANE_W-1:0] lane_old_msg;
  output wire [LDPC_Q_W-1:0] lane_q;
  input wire [LDPC_BETA_W-1:0] lane_beta;  // offset of the layer, 1 to 4
  output wire [LDPC_CHK_LANE_W-1:0] lane_new_msg;
  input wire [LDPC_Q_W-1:0] lane_rp_q;
  input wire [LDPC_POS_W-1:0] lane_rp_pos;
  input wire [LDPC_CHK_LANE_W-1:0] lane_rp_msg;
  output wire lane_rp_sign;
  input wire lane_wr_load;  // replay edge moves to the write stage
  output wire [LDPC_POST_W-1:0] lane_wr_post;  // write stage, lane order

  localparam SUM_W = LDPC_Q_W + 1;

  // OLD MESSAGE
  wire [LDPC_MAG_W-1:0] old_min1 = lane_old_msg[LDPC_CHK_MIN1_LSB+:LDPC_MAG_W];
  wire [LDPC_MAG_W-1:0] old_min2 = lane_old_msg[LDPC_CHK_MIN2_LSB+:LDPC_MAG_W];
  wire [LDPC_POS_W-1:0] old_idx = lane_old_msg[LDPC_CHK_IDX_LSB+:LDPC_POS_W];
  wire [LDPC_MAG_W-1:0] old_mag = (lane_pos == old_idx) ? old_min2 : old_min1;
  wire [  LDPC_Q_W-1:0] old_r_mag = lane_zero_r ? {LDPC_Q_W{1'b0}} : {{(LDPC_Q_W - LDPC_MAG_W) {1'b0}}, old_mag};
  wire [LDPC_Q_W-1:0] old_r = lane_old_sign ? -old_r_mag : old_r_mag;

  // VARIABLE-TO-CHECK VALUE
  wire [LDPC_Q_W-1:0] post_ext = {lane_post[LDPC_POST_W-1], lane_post};
  wire [LDPC_Q_W-1:0] q = post_ext - old_r;
  wire q_sign = q[LDPC_Q_W-1];
  wire [LDPC_Q_W-1:0] q_abs = q_sign ? -q : q;
  wire [LDPC_MAG_W-1:0] q_mag = (q_abs > LDPC_MAG_MAX[LDPC_Q_W-1:0]) ? LDPC_MAG_MAX[LDPC_MAG_W-1:0] : q_abs[LDPC_MAG_W-1:0];

  assign lane_q = q;

  // RUNNING MINIMA
  reg [LDPC_MAG_W-1:0] acc_min1;
  reg [LDPC_MAG_W-1:0] acc_min2;
  reg [LDPC_POS_W-1:0] acc_idx;
  reg                  acc_par;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_min1 <= {LDPC_MAG_W{1'b0}};
      acc_min2 <= {LDPC_MAG_W{1'b0}};
      acc_idx  <= {LDPC_POS_W{1'b0}};
      acc_par  <= 1'b0;
    end else if (lane_upd) begin
      if (lane_first) begin
        acc_min1 <= q_mag;
        acc_min2 <= LDPC_MAG_MAX[LDPC_MAG_W-1:0];
        acc_idx  <= lane_pos;
        acc_par  <= q_sign;
      end else begin
        if (q_mag < acc_min1) begin
          acc_min1 <= q_mag;
          acc_min2 <= acc_min1;
          acc_idx  <= lane_pos;
        end else if (q_mag < acc_min2) begin
          acc_min2 <= q_mag;
        end
        acc_par <= acc_par ^ q_sign;
      end
    end
  end

  // NEW MESSAGE, OFFSET APPLIED
  wire [LDPC_MAG_W-1:0] beta = {{(LDPC_MAG_W - LDPC_BETA_W) {1'b0}}, lane_beta};
  wire [LDPC_MAG_W-1:0] new_min1 = (acc_min1 > beta) ? acc_min1 - beta : {LDPC_MAG_W{1'b0}};
  wire [LDPC_MAG_W-1:0] new_min2 = (acc_min2 > beta) ? acc_min2 - beta : {LDPC_MAG_W{1'b0}};

  assign lane_new_msg = {acc_par, acc_idx, new_min2, new_min1};

  // REPLAY
  wire [LDPC_MAG_W-1:0] rp_min1 = lane_rp_msg[LDPC_CHK_MIN1_LSB+:LDPC_MAG_W];
  wire [LDPC_MAG_W-1:0] rp_min2 = lane_rp_msg[LDPC_CHK_MIN2_LSB+:LDPC_MAG_W];
  wire [LDPC_POS_W-1:0] rp_idx = lane_rp_msg[LDPC_CHK_IDX_LSB+:LDPC_POS_W];
  wire                  rp_par = lane_rp_msg[LDPC_CHK_PAR_BIT];
  wire [LDPC_MAG_W-1:0] rp_mag = (lane_rp_pos == rp_idx) ? rp_min2 : rp_min1;
  wire                  rp_sign = rp_par ^ lane_rp_q[LDPC_Q_W-1];

  assign lane_rp_sign = rp_sign;

  // WRITE STAGE
  // Q and R are registered apart and added in the write stage, because the check RAM read
  // leaves no room for the adder and the clip in the replay clock.
  reg [  LDPC_Q_W-1:0] wr_q;
  reg [LDPC_MAG_W-1:0] wr_mag;
  reg                  wr_neg;

  always @(posedge clk) begin
    if (lane_wr_load) begin
      wr_q   <= lane_rp_q;
      wr_mag <= rp_mag;
      wr_neg <= rp_sign;
    end
  end

  wire [SUM_W-1:0] wr_r_mag = {{(SUM_W - LDPC_MAG_W) {1'b0}}, wr_mag};
  wire [SUM_W-1:0] wr_r = wr_neg ? -wr_r_mag : wr_r_mag;
  wire [SUM_W-1:0] wr_sum = {wr_q[LDPC_Q_W-1], wr_q} + wr_r;
  wire [SUM_W-1:0] post_max = LDPC_POST_MAX;
  wire [SUM_W-1:0] post_min = -post_max;

  assign lane_wr_post = ($signed(
      wr_sum
  ) > $signed(
      post_max
  )) ? post_max[LDPC_POST_W-1:0] : ($signed(
      wr_sum
  ) < $signed(
      post_min
  )) ? post_min[LDPC_POST_W-1:0] : wr_sum[LDPC_POST_W-1:0];

endmodule
