// One correlator lane: complex product, lane sum in two halves and the held sum of its group.
module dbd_lre_lane (
    clk,
    a_re,
    a_im,
    b_re,
    b_im,
    enable,
    clear_low,
    add_low,
    first_low,
    last_low,
    add_high,
    last_high,
    sum_re,
    sum_im
);

  `include "dbd_lre_defs.vh"

  input wire clk;
  input signed [LRE_WQ_W-1:0] a_re;
  input signed [LRE_WQ_W-1:0] a_im;
  input signed [LRE_WQ_W-1:0] b_re;
  input signed [LRE_WQ_W-1:0] b_im;
  input wire enable;  // lag in range, with the product
  input wire clear_low;  // group starts, one clock ahead of its first add
  input wire add_low;
  input wire first_low;
  input wire last_low;
  input wire add_high;
  input wire last_high;
  output wire [LRE_LANE_W-1:0] sum_re;
  output wire [LRE_LANE_W-1:0] sum_im;

  localparam HIGH_W = LRE_LANE_W - LRE_LANE_LOW_W;
  localparam TOP_W = LRE_PROD_W - LRE_LANE_LOW_W;

  // PRODUCT
  wire signed [LRE_PROD_W-1:0] prod_re;
  wire signed [LRE_PROD_W-1:0] prod_im;
  reg signed  [LRE_PROD_W-1:0] term_re;
  reg signed  [LRE_PROD_W-1:0] term_im;

  dbd_lre_conj_mult #(
      .A_W  (LRE_WQ_W),
      .B_W  (LRE_WQ_W),
      .SUM_W(LRE_PROD_W)
  ) u_mult (
      .clk    (clk),
      .a_re   (a_re),
      .a_im   (a_im),
      .b_re   (b_re),
      .b_im   (b_im),
      .prod_re(prod_re),
      .prod_im(prod_im)
  );

  always @(posedge clk) begin
    if (enable) begin
      term_re <= prod_re;
      term_im <= prod_im;
    end else begin
      term_re <= {LRE_PROD_W{1'b0}};
      term_im <= {LRE_PROD_W{1'b0}};
    end
  end

  // LANE SUM
  // The low half takes the term, and the high half takes the term's top bits and the low
  // half's carry one clock later.
  reg [LRE_LANE_LOW_W-1:0] low_re;
  reg [LRE_LANE_LOW_W-1:0] low_im;
  reg [HIGH_W-1:0] high_re;
  reg [HIGH_W-1:0] high_im;
  reg carry_re;
  reg carry_im;
  reg [TOP_W-1:0] top_re;
  reg [TOP_W-1:0] top_im;
  reg [LRE_LANE_LOW_W-1:0] hold_low_re;
  reg [LRE_LANE_LOW_W-1:0] hold_low_im;
  reg [HIGH_W-1:0] hold_high_re;
  reg [HIGH_W-1:0] hold_high_im;

  wire [LRE_LANE_LOW_W:0] low_next_re = {1'b0, low_re} + {1'b0, term_re[LRE_LANE_LOW_W-1:0]};
  wire [LRE_LANE_LOW_W:0] low_next_im = {1'b0, low_im} + {1'b0, term_im[LRE_LANE_LOW_W-1:0]};
  wire [HIGH_W-1:0] top_wide_re = {{(HIGH_W - TOP_W) {top_re[TOP_W-1]}}, top_re};
  wire [HIGH_W-1:0] top_wide_im = {{(HIGH_W - TOP_W) {top_im[TOP_W-1]}}, top_im};
  wire [HIGH_W-1:0] high_next_re = high_re + top_wide_re + {{(HIGH_W - 1) {1'b0}}, carry_re};
  wire [HIGH_W-1:0] high_next_im = high_im + top_wide_im + {{(HIGH_W - 1) {1'b0}}, carry_im};

  // A new group clears each half while the last add of the group before completes, so the
  // finished halves are copied out from the adders rather than from the registers.
  always @(posedge clk) begin
    if (clear_low) begin
      low_re <= {LRE_LANE_LOW_W{1'b0}};
      low_im <= {LRE_LANE_LOW_W{1'b0}};
    end else if (add_low) begin
      low_re <= low_next_re[LRE_LANE_LOW_W-1:0];
      low_im <= low_next_im[LRE_LANE_LOW_W-1:0];
    end
    if (add_low) begin
      carry_re <= low_next_re[LRE_LANE_LOW_W];
      carry_im <= low_next_im[LRE_LANE_LOW_W];
      top_re   <= term_re[LRE_PROD_W-1:LRE_LANE_LOW_W];
      top_im   <= term_im[LRE_PROD_W-1:LRE_LANE_LOW_W];
    end
    if (add_low && first_low) begin
      high_re <= {HIGH_W{1'b0}};
      high_im <= {HIGH_W{1'b0}};
    end else if (add_high) begin
      high_re <= high_next_re;
      high_im <= high_next_im;
    end

    // HELD SUM
    if (add_low && last_low) begin
      hold_low_re <= low_next_re[LRE_LANE_LOW_W-1:0];
      hold_low_im <= low_next_im[LRE_LANE_LOW_W-1:0];
    end
    if (add_high && last_high) begin
      hold_high_re <= high_next_re;
      hold_high_im <= high_next_im;
    end
  end

  assign sum_re = {hold_high_re, hold_low_re};
  assign sum_im = {hold_high_im, hold_low_im};

endmodule
