// Weighting of the held lane sums by 1/(L0 - m) and their sum S.
module dbd_lre_weigh (
    clk,
    rst_n,
    clear,
    start,
    l0,
    lags,
    hold_m0,
    hold_re,
    hold_im,
    busy,
    sum_re,
    sum_im
);

  `include "dbd_defs.vh"
  `include "dbd_lre_defs.vh"

  localparam LANE_IDX_W = 3;
  localparam [LANE_IDX_W-1:0] LANE_LAST = {LANE_IDX_W{1'b1}};
  localparam SUM_HIGH_W = LRE_SUM_W - LRE_SUM_LOW_W;
  localparam WSUM_TOP_W = LRE_WSUM_W - LRE_SUM_LOW_W;

  input wire clk;
  input wire rst_n;
  input wire clear;  // engine idle, S starts again from zero
  input wire start;  // held sums of a new group
  input wire [DBD_L0_W-1:0] l0;
  input wire [LRE_N_W-1:0] lags;
  input wire [DBD_L0_W-1:0] hold_m0;
  input wire [LRE_LANES*LRE_LANE_W-1:0] hold_re;
  input wire [LRE_LANES*LRE_LANE_W-1:0] hold_im;
  output wire busy;
  output wire [LRE_SUM_W-1:0] sum_re;
  output wire [LRE_SUM_W-1:0] sum_im;

  // WEIGHTING SEQUENCER
  reg weigh_active;
  reg [LANE_IDX_W-1:0] weigh_lane;
  reg w1_valid;
  reg w2_valid;
  reg w3_valid;
  reg w4_valid;
  reg signed [LRE_LANE_W-1:0] w1_re;
  reg signed [LRE_LANE_W-1:0] w1_im;
  reg [LRE_WEIGHT_W-1:0] w1_weight;
  wire signed [LRE_WSUM_W-1:0] w3_re;
  wire signed [LRE_WSUM_W-1:0] w3_im;

  wire [DBD_L0_W:0] weigh_m = {1'b0, hold_m0} + {5'd0, weigh_lane};
  wire weigh_in_range = (weigh_m <= {2'b00, lags});
  wire [DBD_L0_W-1:0] weigh_distance = l0 - weigh_m[DBD_L0_W-1:0];
  wire [LRE_WEIGHT_W-1:0] weight_value;

  dbd_lre_weight_rom u_weight (
      .distance(weigh_distance),
      .weight  (weight_value)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weigh_active <= 1'b0;
      weigh_lane   <= {LANE_IDX_W{1'b0}};
      w1_valid     <= 1'b0;
      w2_valid     <= 1'b0;
      w3_valid     <= 1'b0;
      w4_valid     <= 1'b0;
    end else begin
      if (start) begin
        weigh_active <= 1'b1;
        weigh_lane   <= {LANE_IDX_W{1'b0}};
      end else if (weigh_active) begin
        weigh_lane <= weigh_lane + 1'b1;
        if (weigh_lane == LANE_LAST) begin
          weigh_active <= 1'b0;
        end
      end
      w1_valid <= weigh_active && weigh_in_range;
      w2_valid <= w1_valid;
      w3_valid <= w2_valid;
      w4_valid <= w3_valid;
    end
  end

  assign busy = weigh_active || w1_valid || w2_valid || w3_valid || w4_valid;

  // LANE SELECT
  wire [LRE_LANE_W-1:0] lane_re[0:LRE_LANES-1];
  wire [LRE_LANE_W-1:0] lane_im[0:LRE_LANES-1];
  genvar g;

  generate
    for (g = 0; g < LRE_LANES; g = g + 1) begin : g_lane
      assign lane_re[g] = hold_re[g*LRE_LANE_W+:LRE_LANE_W];
      assign lane_im[g] = hold_im[g*LRE_LANE_W+:LRE_LANE_W];
    end
  endgenerate

  always @(posedge clk) begin
    w1_re     <= $signed(lane_re[weigh_lane]);
    w1_im     <= $signed(lane_im[weigh_lane]);
    w1_weight <= weight_value;
  end

  // Lane sum times weight, over the two stages of the shared multiplier
  dbd_mult #(
      .A_W(LRE_LANE_W),
      .B_W(LRE_WEIGHT_W + 1)
  ) u_weigh_re (
      .clk    (clk),
      .a      (w1_re),
      .b      ($signed({1'b0, w1_weight})),
      .product(w3_re)
  );

  dbd_mult #(
      .A_W(LRE_LANE_W),
      .B_W(LRE_WEIGHT_W + 1)
  ) u_weigh_im (
      .clk    (clk),
      .a      (w1_im),
      .b      ($signed({1'b0, w1_weight})),
      .product(w3_im)
  );

  // WEIGHTED SUM
  // S is added in two halves one clock apart, the high half in w4.
  reg [LRE_SUM_LOW_W-1:0] sum_low_re;
  reg [LRE_SUM_LOW_W-1:0] sum_low_im;
  reg [SUM_HIGH_W-1:0] sum_high_re;
  reg [SUM_HIGH_W-1:0] sum_high_im;
  reg sum_carry_re;
  reg sum_carry_im;
  reg [WSUM_TOP_W-1:0] w4_top_re;
  reg [WSUM_TOP_W-1:0] w4_top_im;

  wire [LRE_SUM_LOW_W:0] sum_low_next_re = {1'b0, sum_low_re} + {1'b0, w3_re[LRE_SUM_LOW_W-1:0]};
  wire [LRE_SUM_LOW_W:0] sum_low_next_im = {1'b0, sum_low_im} + {1'b0, w3_im[LRE_SUM_LOW_W-1:0]};
  wire [SUM_HIGH_W-1:0] sum_high_next_re = sum_high_re
      + {{(SUM_HIGH_W - WSUM_TOP_W) {w4_top_re[WSUM_TOP_W-1]}}, w4_top_re}
      + {{(SUM_HIGH_W - 1) {1'b0}}, sum_carry_re};
  wire [SUM_HIGH_W-1:0] sum_high_next_im = sum_high_im
      + {{(SUM_HIGH_W - WSUM_TOP_W) {w4_top_im[WSUM_TOP_W-1]}}, w4_top_im}
      + {{(SUM_HIGH_W - 1) {1'b0}}, sum_carry_im};

  always @(posedge clk) begin
    if (clear) begin
      sum_low_re  <= {LRE_SUM_LOW_W{1'b0}};
      sum_low_im  <= {LRE_SUM_LOW_W{1'b0}};
      sum_high_re <= {SUM_HIGH_W{1'b0}};
      sum_high_im <= {SUM_HIGH_W{1'b0}};
    end else begin
      if (w3_valid) begin
        sum_low_re <= sum_low_next_re[LRE_SUM_LOW_W-1:0];
        sum_low_im <= sum_low_next_im[LRE_SUM_LOW_W-1:0];
      end
      if (w4_valid) begin
        sum_high_re <= sum_high_next_re;
        sum_high_im <= sum_high_next_im;
      end
    end
    if (w3_valid) begin
      sum_carry_re <= sum_low_next_re[LRE_SUM_LOW_W];
      sum_carry_im <= sum_low_next_im[LRE_SUM_LOW_W];
      w4_top_re    <= w3_re[LRE_WSUM_W-1:LRE_SUM_LOW_W];
      w4_top_im    <= w3_im[LRE_WSUM_W-1:LRE_SUM_LOW_W];
    end
  end

  assign sum_re = {sum_high_re, sum_low_re};
  assign sum_im = {sum_high_im, sum_low_im};

endmodule
