// Lag line and correlator lanes of the estimator, with the held sums of the last lane group.
module dbd_lre_corr (
    clk,
    lags,
    a_re,
    a_im,
    b_re,
    b_im,
    c1_valid,
    c1_step,
    c1_m0,
    c4_valid,
    c4_first,
    c5_valid,
    c5_first,
    c5_last,
    c5_m0,
    c6_valid,
    c6_last,
    hold_m0,
    hold_re,
    hold_im
);

  `include "dbd_defs.vh"
  `include "dbd_lre_defs.vh"

  localparam LANE_IDX_W = 3;

  input wire clk;
  input wire [LRE_N_W-1:0] lags;
  input signed [LRE_WQ_W-1:0] a_re;  // z(k), registered
  input signed [LRE_WQ_W-1:0] a_im;
  input signed [LRE_WQ_W-1:0] b_re;  // z(k - m0), registered
  input signed [LRE_WQ_W-1:0] b_im;
  input wire c1_valid;
  input wire [DBD_L0_W-1:0] c1_step;
  input wire [DBD_L0_W-1:0] c1_m0;
  input wire c4_valid;
  input wire c4_first;
  input wire c5_valid;
  input wire c5_first;
  input wire c5_last;
  input wire [DBD_L0_W-1:0] c5_m0;
  input wire c6_valid;
  input wire c6_last;
  output reg [DBD_L0_W-1:0] hold_m0;
  output wire [LRE_LANES*LRE_LANE_W-1:0] hold_re;  // lane j at bits j*LRE_LANE_W
  output wire [LRE_LANES*LRE_LANE_W-1:0] hold_im;

  // LAG LINE
  reg signed [LRE_WQ_W-1:0] lag_re[0:LRE_LANES-1];
  reg signed [LRE_WQ_W-1:0] lag_im[0:LRE_LANES-1];
  reg [LRE_LANES-1:0] c2_enable;
  reg [LRE_LANES-1:0] c3_enable;
  reg [LRE_LANES-1:0] c4_enable;
  integer lane;

  // Lane j multiplies z(k) by z(k - m0 - j); the lag line shifts once per correlator read.
  always @(posedge clk) begin
    if (c1_valid) begin
      lag_re[0] <= b_re;
      lag_im[0] <= b_im;
      for (lane = 1; lane < LRE_LANES; lane = lane + 1) begin
        lag_re[lane] <= lag_re[lane-1];
        lag_im[lane] <= lag_im[lane-1];
      end
    end
    for (lane = 0; lane < LRE_LANES; lane = lane + 1) begin
      c2_enable[lane] <= (c1_step >= {4'd0, lane[LANE_IDX_W-1:0]})
          && ({1'b0, c1_m0} + {5'd0, lane[LANE_IDX_W-1:0]} <= {2'b00, lags});
    end
  end

  // LANES
  always @(posedge clk) begin
    c3_enable <= c2_enable;
    c4_enable <= c3_enable;
    if (c5_valid && c5_last) begin
      hold_m0 <= c5_m0;
    end
  end

  // Each lane's sum is held from the end of its group, low half in c5 and high half in c6,
  // while the next group accumulates.
  genvar g;
  generate
    for (g = 0; g < LRE_LANES; g = g + 1) begin : g_lane
      dbd_lre_lane u_lane (
          .clk      (clk),
          .a_re     (a_re),
          .a_im     (a_im),
          .b_re     (lag_re[g]),
          .b_im     (lag_im[g]),
          .enable   (c4_enable[g]),
          .clear_low(c4_valid && c4_first),
          .add_low  (c5_valid),
          .first_low(c5_first),
          .last_low (c5_last),
          .add_high (c6_valid),
          .last_high(c6_last),
          .sum_re   (hold_re[g*LRE_LANE_W+:LRE_LANE_W]),
          .sum_im   (hold_im[g*LRE_LANE_W+:LRE_LANE_W])
      );
    end
  endgenerate

endmodule
