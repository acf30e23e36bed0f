// Phase pass of the estimator: derotation of the preamble by the frequency estimate and its sum P.
module dbd_lre_phase (
    clk,
    clear,
    load,
    advance,
    freq,
    even_re,
    even_im,
    odd_re,
    odd_im,
    p6_valid,
    p7_valid,
    psum_re,
    psum_im
);

  `include "dbd_defs.vh"
  `include "dbd_lre_defs.vh"

  localparam PSUM_HIGH_W = LRE_PSUM_W - LRE_PSUM_LOW_W;
  localparam PAIR_TOP_W = LRE_PAIR_W - LRE_PSUM_LOW_W;
  localparam ACC_HIGH_W = LRE_ACC_W - LRE_ACC_LOW_W;

  input wire clk;
  input wire clear;  // engine idle, P starts again from zero
  input wire load;  // frequency estimate ready
  input wire advance;  // one pair of reads issued
  input wire [DBD_FREQ_W-1:0] freq;
  input signed [LRE_WQ_W-1:0] even_re;  // z(k), registered
  input signed [LRE_WQ_W-1:0] even_im;
  input signed [LRE_WQ_W-1:0] odd_re;  // z(k + 1), registered
  input signed [LRE_WQ_W-1:0] odd_im;
  input wire p6_valid;
  input wire p7_valid;
  output wire [LRE_PSUM_W-1:0] psum_re;
  output wire [LRE_PSUM_W-1:0] psum_im;

  // PHASE ACCUMULATORS
  // The phases k F of the even and odd reads are kept as a low half, a high half and the low
  // half's last carry, which the high half takes in its next update. The table index adds
  // that carry back, so every result is exact and no add spans all 24 bits.
  reg [LRE_ACC_W-1:0] phase_step2;
  reg [LRE_ACC_LOW_W-1:0] even_low;
  reg [LRE_ACC_LOW_W-1:0] odd_low;
  reg [ACC_HIGH_W-1:0] even_high;
  reg [ACC_HIGH_W-1:0] odd_high;
  reg even_carry;
  reg odd_carry;

  wire [LRE_ACC_LOW_W:0] even_low_next = {1'b0, even_low} + {1'b0, phase_step2[LRE_ACC_LOW_W-1:0]};
  wire [LRE_ACC_LOW_W:0] odd_low_next = {1'b0, odd_low} + {1'b0, phase_step2[LRE_ACC_LOW_W-1:0]};
  wire [ACC_HIGH_W-1:0] step2_high = phase_step2[LRE_ACC_W-1:LRE_ACC_LOW_W];

  always @(posedge clk) begin
    if (load) begin
      even_low    <= {LRE_ACC_LOW_W{1'b0}};
      even_high   <= {ACC_HIGH_W{1'b0}};
      even_carry  <= 1'b0;
      odd_low     <= freq[LRE_ACC_LOW_W-1:0];
      odd_high    <= freq[DBD_FREQ_W-1:LRE_ACC_LOW_W];
      odd_carry   <= 1'b0;
      phase_step2 <= {freq[DBD_FREQ_W-2:0], 1'b0};
    end
    if (advance) begin
      even_low   <= even_low_next[LRE_ACC_LOW_W-1:0];
      even_carry <= even_low_next[LRE_ACC_LOW_W];
      even_high  <= even_high + step2_high + {{(ACC_HIGH_W - 1) {1'b0}}, even_carry};
      odd_low    <= odd_low_next[LRE_ACC_LOW_W-1:0];
      odd_carry  <= odd_low_next[LRE_ACC_LOW_W];
      odd_high   <= odd_high + step2_high + {{(ACC_HIGH_W - 1) {1'b0}}, odd_carry};
    end
  end

  // TABLES
  reg [LRE_TAB_W-1:0] table_even;
  reg [LRE_TAB_W-1:0] table_odd;
  wire signed [LRE_TRIG_W-1:0] cos_even;
  wire signed [LRE_TRIG_W-1:0] sin_even;
  wire signed [LRE_TRIG_W-1:0] cos_odd;
  wire signed [LRE_TRIG_W-1:0] sin_odd;

  always @(posedge clk) begin
    table_even <= even_high + {{(LRE_TAB_W - 1) {1'b0}}, even_carry}
        + {{(LRE_TAB_W - 1) {1'b0}}, even_low[LRE_ACC_LOW_W-1]};
    table_odd <= odd_high + {{(LRE_TAB_W - 1) {1'b0}}, odd_carry}
        + {{(LRE_TAB_W - 1) {1'b0}}, odd_low[LRE_ACC_LOW_W-1]};
  end

  dbd_lre_sincos u_sincos_even (
      .clk   (clk),
      .phase (table_even),
      .cosine(cos_even),
      .sine  (sin_even)
  );

  dbd_lre_sincos u_sincos_odd (
      .clk   (clk),
      .phase (table_odd),
      .cosine(cos_odd),
      .sine  (sin_odd)
  );

  // ROTATION
  wire signed [LRE_PTERM_W-1:0] even_prod_re;
  wire signed [LRE_PTERM_W-1:0] even_prod_im;
  wire signed [LRE_PTERM_W-1:0] odd_prod_re;
  wire signed [LRE_PTERM_W-1:0] odd_prod_im;
  reg signed [LRE_PTERM_W-1:0] even_term_re, even_term_im, odd_term_re, odd_term_im;
  reg signed  [LRE_PAIR_W-1:0] pair_re;
  reg signed  [LRE_PAIR_W-1:0] pair_im;
  wire signed [LRE_PAIR_W-1:0] even_wide_re = $signed({even_term_re[LRE_PTERM_W-1], even_term_re});
  wire signed [LRE_PAIR_W-1:0] even_wide_im = $signed({even_term_im[LRE_PTERM_W-1], even_term_im});
  wire signed [LRE_PAIR_W-1:0] odd_wide_re = $signed({odd_term_re[LRE_PTERM_W-1], odd_term_re});
  wire signed [LRE_PAIR_W-1:0] odd_wide_im = $signed({odd_term_im[LRE_PTERM_W-1], odd_term_im});

  dbd_lre_conj_mult #(
      .A_W  (LRE_WQ_W),
      .B_W  (LRE_TRIG_W),
      .SUM_W(LRE_PTERM_W)
  ) u_even (
      .clk    (clk),
      .a_re   (even_re),
      .a_im   (even_im),
      .b_re   (cos_even),
      .b_im   (sin_even),
      .prod_re(even_prod_re),
      .prod_im(even_prod_im)
  );

  dbd_lre_conj_mult #(
      .A_W  (LRE_WQ_W),
      .B_W  (LRE_TRIG_W),
      .SUM_W(LRE_PTERM_W)
  ) u_odd (
      .clk    (clk),
      .a_re   (odd_re),
      .a_im   (odd_im),
      .b_re   (cos_odd),
      .b_im   (sin_odd),
      .prod_re(odd_prod_re),
      .prod_im(odd_prod_im)
  );

  always @(posedge clk) begin
    even_term_re <= even_prod_re;
    even_term_im <= even_prod_im;
    odd_term_re  <= odd_prod_re;
    odd_term_im  <= odd_prod_im;
    pair_re      <= even_wide_re + odd_wide_re;
    pair_im      <= even_wide_im + odd_wide_im;
  end

  // PHASE SUM
  // P is added in two halves one clock apart, the low half in p6 and the high half in p7.
  reg [LRE_PSUM_LOW_W-1:0] psum_low_re;
  reg [LRE_PSUM_LOW_W-1:0] psum_low_im;
  reg [PSUM_HIGH_W-1:0] psum_high_re;
  reg [PSUM_HIGH_W-1:0] psum_high_im;
  reg psum_carry_re;
  reg psum_carry_im;
  reg [PAIR_TOP_W-1:0] pair_top_re;
  reg [PAIR_TOP_W-1:0] pair_top_im;

  wire [LRE_PSUM_LOW_W:0] psum_low_next_re = {1'b0, psum_low_re}
      + {1'b0, pair_re[LRE_PSUM_LOW_W-1:0]};
  wire [LRE_PSUM_LOW_W:0] psum_low_next_im = {1'b0, psum_low_im}
      + {1'b0, pair_im[LRE_PSUM_LOW_W-1:0]};
  wire [PSUM_HIGH_W-1:0] psum_high_next_re = psum_high_re
      + {{(PSUM_HIGH_W - PAIR_TOP_W) {pair_top_re[PAIR_TOP_W-1]}}, pair_top_re}
      + {{(PSUM_HIGH_W - 1) {1'b0}}, psum_carry_re};
  wire [PSUM_HIGH_W-1:0] psum_high_next_im = psum_high_im
      + {{(PSUM_HIGH_W - PAIR_TOP_W) {pair_top_im[PAIR_TOP_W-1]}}, pair_top_im}
      + {{(PSUM_HIGH_W - 1) {1'b0}}, psum_carry_im};

  always @(posedge clk) begin
    if (clear) begin
      psum_low_re  <= {LRE_PSUM_LOW_W{1'b0}};
      psum_low_im  <= {LRE_PSUM_LOW_W{1'b0}};
      psum_high_re <= {PSUM_HIGH_W{1'b0}};
      psum_high_im <= {PSUM_HIGH_W{1'b0}};
    end else begin
      if (p6_valid) begin
        psum_low_re <= psum_low_next_re[LRE_PSUM_LOW_W-1:0];
        psum_low_im <= psum_low_next_im[LRE_PSUM_LOW_W-1:0];
      end
      if (p7_valid) begin
        psum_high_re <= psum_high_next_re;
        psum_high_im <= psum_high_next_im;
      end
    end
    if (p6_valid) begin
      psum_carry_re <= psum_low_next_re[LRE_PSUM_LOW_W];
      psum_carry_im <= psum_low_next_im[LRE_PSUM_LOW_W];
      pair_top_re   <= pair_re[LRE_PAIR_W-1:LRE_PSUM_LOW_W];
      pair_top_im   <= pair_im[LRE_PAIR_W-1:LRE_PSUM_LOW_W];
    end
  end

  assign psum_re = {psum_high_re, psum_low_re};
  assign psum_im = {psum_high_im, psum_low_im};

endmodule
