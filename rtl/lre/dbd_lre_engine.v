// Luise-Reggiannini frequency estimate and data-aided phase of one preamble buffer.
module dbd_lre_engine (
    clk,
    rst_n,
    start,
    start_l0,
    start_exp,
    busy,
    rd_en_a,
    rd_addr_a,
    rd_data_a,
    rd_en_b,
    rd_addr_b,
    rd_data_b,
    done,
    done_freq,
    done_phase
);

  `include "dbd_defs.vh"
  `include "dbd_lre_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [DBD_L0_W-1:0] start_l0;
  input wire [LRE_EXP_W-1:0] start_exp;
  output wire busy;
  output wire rd_en_a;
  output wire [LRE_BUF_AW-1:0] rd_addr_a;
  input wire [LRE_BUF_W-1:0] rd_data_a;
  output wire rd_en_b;
  output wire [LRE_BUF_AW-1:0] rd_addr_b;
  input wire [LRE_BUF_W-1:0] rd_data_b;
  output reg done;
  output reg [DBD_FREQ_W-1:0] done_freq;
  output reg [DBD_PHASE_W-1:0] done_phase;

  localparam ST_IDLE = 3'd0;
  localparam ST_CORR = 3'd1;
  localparam ST_CORR_DRAIN = 3'd2;
  localparam ST_FREQ_ANGLE = 3'd3;
  localparam ST_FREQ_SCALE = 3'd4;
  localparam ST_PHASE = 3'd5;
  localparam ST_PHASE_DRAIN = 3'd6;
  localparam ST_PHASE_ANGLE = 3'd7;

  localparam FREQ_SHIFT = 16;
  localparam FPROD_W = FREQ_SHIFT + DBD_FREQ_W;
  localparam FMULT_W = LRE_ANGLE_W + LRE_SCALE_W + 1;  // angle times scale
  localparam signed [FPROD_W-1:0] FREQ_ROUND = 1 << (FREQ_SHIFT - 1);
  localparam [LRE_ANGLE_W-1:0] PHASE_OFFSET = 1 << (LRE_ANGLE_W - 3);  // eighth of a cycle
  localparam [LRE_ANGLE_W-1:0] PHASE_ROUND = 8;
  localparam LANE_IDX_W = 3;
  localparam [LANE_IDX_W-1:0] LANE_LAST = {LANE_IDX_W{1'b1}};
  localparam [DBD_L0_W:0] LANE_COUNT = LRE_LANES;
  localparam SUM_HIGH_W = LRE_SUM_W - LRE_SUM_LOW_W;
  localparam WSUM_TOP_W = LRE_WSUM_W - LRE_SUM_LOW_W;
  localparam PSUM_HIGH_W = LRE_PSUM_W - LRE_PSUM_LOW_W;
  localparam PAIR_TOP_W = LRE_PAIR_W - LRE_PSUM_LOW_W;
  localparam ACC_HIGH_W = LRE_ACC_W - LRE_ACC_LOW_W;

  reg [2:0] state;
  reg [DBD_L0_W-1:0] l0;
  reg [LRE_N_W-1:0] lags;
  reg [LRE_EXP_W-1:0] exponent;

  // ISSUE COUNTERS
  reg [DBD_L0_W-1:0] group_m0;
  reg [DBD_L0_W-1:0] index_k;
  reg [LRE_ACC_W-1:0] phase_step2;

  wire corr_issue = (state == ST_CORR);
  wire phase_issue = (state == ST_PHASE);
  wire [DBD_L0_W-1:0] corr_step = index_k - group_m0;
  wire corr_group_end = (index_k == l0 - 1'b1);
  wire corr_all_end = corr_group_end && ({1'b0, group_m0} + LANE_COUNT > {2'b00, lags});
  wire phase_end = (index_k == l0 - 7'd2);

  assign busy = (state != ST_IDLE);
  assign rd_en_a = corr_issue || phase_issue;
  assign rd_en_b = corr_issue || phase_issue;
  assign rd_addr_a = index_k;
  assign rd_addr_b = corr_issue ? corr_step : index_k + 1'b1;

  // PIPELINE FLAGS
  reg c1_valid, c2_valid, c3_valid, c4_valid, c5_valid, c6_valid;
  reg c1_first, c2_first, c3_first, c4_first, c5_first;
  reg c1_last, c2_last, c3_last, c4_last, c5_last, c6_last;
  reg [DBD_L0_W-1:0] c1_m0, c2_m0, c3_m0, c4_m0, c5_m0;
  reg [DBD_L0_W-1:0] c1_step;
  reg p1_valid, p2_valid, p3_valid, p4_valid, p5_valid, p6_valid, p7_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
      c2_valid <= 1'b0;
      c3_valid <= 1'b0;
      c4_valid <= 1'b0;
      c5_valid <= 1'b0;
      c6_valid <= 1'b0;
      p1_valid <= 1'b0;
      p2_valid <= 1'b0;
      p3_valid <= 1'b0;
      p4_valid <= 1'b0;
      p5_valid <= 1'b0;
      p6_valid <= 1'b0;
      p7_valid <= 1'b0;
    end else begin
      c1_valid <= corr_issue;
      c2_valid <= c1_valid;
      c3_valid <= c2_valid;
      c4_valid <= c3_valid;
      c5_valid <= c4_valid;
      c6_valid <= c5_valid;
      p1_valid <= phase_issue;
      p2_valid <= p1_valid;
      p3_valid <= p2_valid;
      p4_valid <= p3_valid;
      p5_valid <= p4_valid;
      p6_valid <= p5_valid;
      p7_valid <= p6_valid;
    end
  end

  always @(posedge clk) begin
    c1_first <= (index_k == group_m0);
    c1_last  <= corr_group_end;
    c1_m0    <= group_m0;
    c1_step  <= corr_step;
    c2_first <= c1_first;
    c2_last  <= c1_last;
    c2_m0    <= c1_m0;
    c3_first <= c2_first;
    c3_last  <= c2_last;
    c3_m0    <= c2_m0;
    c4_first <= c3_first;
    c4_last  <= c3_last;
    c4_m0    <= c3_m0;
    c5_first <= c4_first;
    c5_last  <= c4_last;
    c5_m0    <= c4_m0;
    c6_last  <= c5_last;
  end

  // NORMALIZED READS
  wire signed [LRE_WQ_W-1:0] norm_a_re;
  wire signed [LRE_WQ_W-1:0] norm_a_im;
  wire signed [LRE_WQ_W-1:0] norm_b_re;
  wire signed [LRE_WQ_W-1:0] norm_b_im;

  dbd_lre_norm u_norm_a (
      .word    (rd_data_a),
      .exponent(exponent),
      .wq_re   (norm_a_re),
      .wq_im   (norm_a_im)
  );

  dbd_lre_norm u_norm_b (
      .word    (rd_data_b),
      .exponent(exponent),
      .wq_re   (norm_b_re),
      .wq_im   (norm_b_im)
  );

  reg signed [LRE_WQ_W-1:0] za_re;
  reg signed [LRE_WQ_W-1:0] za_im;
  reg signed [LRE_WQ_W-1:0] zb_re;
  reg signed [LRE_WQ_W-1:0] zb_im;
  reg signed [LRE_WQ_W-1:0] lag_re[0:LRE_LANES-1];
  reg signed [LRE_WQ_W-1:0] lag_im[0:LRE_LANES-1];
  reg [LRE_LANES-1:0] c2_enable;
  integer lane;

  // Lane j multiplies z(k) by z(k - m0 - j); the lag line shifts once per correlator read.
  always @(posedge clk) begin
    if (c1_valid || p1_valid) begin
      za_re <= norm_a_re;
      za_im <= norm_a_im;
      zb_re <= norm_b_re;
      zb_im <= norm_b_im;
    end
    if (c1_valid) begin
      lag_re[0] <= norm_b_re;
      lag_im[0] <= norm_b_im;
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
  reg [LRE_LANES-1:0] c3_enable;
  reg [LRE_LANES-1:0] c4_enable;
  wire [LRE_LANE_W-1:0] hold_re[0:LRE_LANES-1];
  wire [LRE_LANE_W-1:0] hold_im[0:LRE_LANES-1];
  reg [DBD_L0_W-1:0] hold_m0;
  genvar g;

  always @(posedge clk) begin
    c3_enable <= c2_enable;
    c4_enable <= c3_enable;
    if (c5_valid && c5_last) begin
      hold_m0 <= c5_m0;
    end
  end

  // Each lane's sum is held from the end of its group, low half in c5 and high half in c6,
  // while the next group accumulates.
  generate
    for (g = 0; g < LRE_LANES; g = g + 1) begin : g_lane
      dbd_lre_lane u_lane (
          .clk      (clk),
          .a_re     (za_re),
          .a_im     (za_im),
          .b_re     (lag_re[g]),
          .b_im     (lag_im[g]),
          .enable   (c4_enable[g]),
          .clear_low(c4_valid && c4_first),
          .add_low  (c5_valid),
          .first_low(c5_first),
          .last_low (c5_last),
          .add_high (c6_valid),
          .last_high(c6_last),
          .sum_re   (hold_re[g]),
          .sum_im   (hold_im[g])
      );
    end
  endgenerate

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
      if (c6_valid && c6_last) begin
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

  always @(posedge clk) begin
    w1_re     <= $signed(hold_re[weigh_lane]);
    w1_im     <= $signed(hold_im[weigh_lane]);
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
    if (state == ST_IDLE) begin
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

  // PHASE PASS ACCUMULATORS
  // The phases k F of the even and odd reads are kept as a low half, a high half and the low
  // half's last carry, which the high half takes in its next update. The table index adds
  // that carry back, so every result is exact and no add spans all 24 bits.
  reg [LRE_ACC_LOW_W-1:0] even_low;
  reg [LRE_ACC_LOW_W-1:0] odd_low;
  reg [ACC_HIGH_W-1:0] even_high;
  reg [ACC_HIGH_W-1:0] odd_high;
  reg even_carry;
  reg odd_carry;

  wire [LRE_ACC_LOW_W:0] even_low_next = {1'b0, even_low} + {1'b0, phase_step2[LRE_ACC_LOW_W-1:0]};
  wire [LRE_ACC_LOW_W:0] odd_low_next = {1'b0, odd_low} + {1'b0, phase_step2[LRE_ACC_LOW_W-1:0]};
  wire [ACC_HIGH_W-1:0] step2_high = phase_step2[LRE_ACC_W-1:LRE_ACC_LOW_W];

  // PHASE PASS TABLES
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

  // PHASE PASS ROTATION
  wire signed [LRE_PTERM_W-1:0] even_prod_re;
  wire signed [LRE_PTERM_W-1:0] even_prod_im;
  wire signed [LRE_PTERM_W-1:0] odd_prod_re;
  wire signed [LRE_PTERM_W-1:0] odd_prod_im;
  reg signed [LRE_PTERM_W-1:0] even_re, even_im, odd_re, odd_im;
  reg signed  [LRE_PAIR_W-1:0] pair_re;
  reg signed  [LRE_PAIR_W-1:0] pair_im;
  wire signed [LRE_PAIR_W-1:0] even_wide_re = $signed({even_re[LRE_PTERM_W-1], even_re});
  wire signed [LRE_PAIR_W-1:0] even_wide_im = $signed({even_im[LRE_PTERM_W-1], even_im});
  wire signed [LRE_PAIR_W-1:0] odd_wide_re = $signed({odd_re[LRE_PTERM_W-1], odd_re});
  wire signed [LRE_PAIR_W-1:0] odd_wide_im = $signed({odd_im[LRE_PTERM_W-1], odd_im});

  dbd_lre_conj_mult #(
      .A_W  (LRE_WQ_W),
      .B_W  (LRE_TRIG_W),
      .SUM_W(LRE_PTERM_W)
  ) u_even (
      .clk    (clk),
      .a_re   (za_re),
      .a_im   (za_im),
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
      .a_re   (zb_re),
      .a_im   (zb_im),
      .b_re   (cos_odd),
      .b_im   (sin_odd),
      .prod_re(odd_prod_re),
      .prod_im(odd_prod_im)
  );

  always @(posedge clk) begin
    even_re <= even_prod_re;
    even_im <= even_prod_im;
    odd_re  <= odd_prod_re;
    odd_im  <= odd_prod_im;
    pair_re <= even_wide_re + odd_wide_re;
    pair_im <= even_wide_im + odd_wide_im;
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
    if (state == ST_IDLE) begin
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

  // ANGLE AND FREQUENCY SCALE
  reg cordic_start;
  wire cordic_done;
  wire signed [LRE_ANGLE_W-1:0] cordic_angle;
  wire [LRE_SCALE_W-1:0] freq_scale;
  wire signed [FMULT_W-1:0] freq_product;
  reg scale_phase;
  reg signed [LRE_CORDIC_IN_W-1:0] cordic_x;
  reg signed [LRE_CORDIC_IN_W-1:0] cordic_y;
  wire [LRE_PSUM_W-1:0] psum_re = {psum_high_re, psum_low_re};
  wire [LRE_PSUM_W-1:0] psum_im = {psum_high_im, psum_low_im};
  wire [LRE_SUM_W-1:0] sum_re = {sum_high_re, sum_low_re};
  wire [LRE_SUM_W-1:0] sum_im = {sum_high_im, sum_low_im};

  always @(*) begin
    if (state == ST_PHASE_DRAIN || state == ST_PHASE_ANGLE) begin
      cordic_x = $signed({{(LRE_CORDIC_IN_W - LRE_PSUM_W) {psum_re[LRE_PSUM_W-1]}}, psum_re});
      cordic_y = $signed({{(LRE_CORDIC_IN_W - LRE_PSUM_W) {psum_im[LRE_PSUM_W-1]}}, psum_im});
    end else begin
      cordic_x = $signed(sum_re);
      cordic_y = $signed(sum_im);
    end
  end

  dbd_lre_cordic u_cordic (
      .clk  (clk),
      .rst_n(rst_n),
      .start(cordic_start),
      .in_x (cordic_x),
      .in_y (cordic_y),
      .done (cordic_done),
      .angle(cordic_angle)
  );

  reg [LRE_SCALE_W-1:0] freq_scale_q;

  dbd_lre_freq_rom u_freq_rom (
      .lags (lags),
      .scale(freq_scale)
  );

  always @(posedge clk) begin
    freq_scale_q <= freq_scale;
  end

  // The angle is held after the CORDIC finishes, so the product is ready in the second
  // scale clock without an enable.
  dbd_mult #(
      .A_W(LRE_ANGLE_W),
      .B_W(LRE_SCALE_W + 1)
  ) u_freq (
      .clk    (clk),
      .a      (cordic_angle),
      .b      ($signed({1'b0, freq_scale_q})),
      .product(freq_product)
  );

  wire signed [FPROD_W-1:0] freq_rounded = $signed(
      {{(FPROD_W - FMULT_W) {freq_product[FMULT_W-1]}}, freq_product}
  ) + FREQ_ROUND;
  wire [LRE_ANGLE_W-1:0] phase_rounded = $unsigned(cordic_angle) - PHASE_OFFSET + PHASE_ROUND;

  wire corr_drained = !(c1_valid || c2_valid || c3_valid || c4_valid || c5_valid || c6_valid
      || weigh_active || w1_valid || w2_valid || w3_valid || w4_valid);
  wire phase_drained = !(p1_valid || p2_valid || p3_valid || p4_valid || p5_valid || p6_valid
      || p7_valid);

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      cordic_start <= 1'b0;
      scale_phase  <= 1'b0;
      done         <= 1'b0;
      l0           <= {DBD_L0_W{1'b0}};
      lags         <= {LRE_N_W{1'b0}};
      exponent     <= {LRE_EXP_W{1'b0}};
      group_m0     <= {DBD_L0_W{1'b0}};
      index_k      <= {DBD_L0_W{1'b0}};
    end else begin
      cordic_start <= 1'b0;
      done         <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (start) begin
            state    <= ST_CORR;
            l0       <= start_l0;
            lags     <= start_l0[DBD_L0_W-1:1];
            exponent <= start_exp;
            group_m0 <= {{(DBD_L0_W - 1) {1'b0}}, 1'b1};
            index_k  <= {{(DBD_L0_W - 1) {1'b0}}, 1'b1};
          end
        end
        ST_CORR: begin
          if (corr_all_end) begin
            state <= ST_CORR_DRAIN;
          end else if (corr_group_end) begin
            group_m0 <= group_m0 + LANE_COUNT[DBD_L0_W-1:0];
            index_k  <= group_m0 + LANE_COUNT[DBD_L0_W-1:0];
          end else begin
            index_k <= index_k + 1'b1;
          end
        end
        ST_CORR_DRAIN: begin
          if (corr_drained) begin
            state        <= ST_FREQ_ANGLE;
            cordic_start <= 1'b1;
          end
        end
        ST_FREQ_ANGLE: begin
          if (cordic_done) begin
            state       <= ST_FREQ_SCALE;
            scale_phase <= 1'b0;
          end
        end
        ST_FREQ_SCALE: begin
          scale_phase <= 1'b1;
          if (scale_phase) begin
            state   <= ST_PHASE;
            index_k <= {DBD_L0_W{1'b0}};
          end
        end
        ST_PHASE: begin
          index_k <= index_k + 7'd2;
          if (phase_end) begin
            state <= ST_PHASE_DRAIN;
          end
        end
        ST_PHASE_DRAIN: begin
          if (phase_drained) begin
            state        <= ST_PHASE_ANGLE;
            cordic_start <= 1'b1;
          end
        end
        ST_PHASE_ANGLE: begin
          if (cordic_done) begin
            state <= ST_IDLE;
            done  <= 1'b1;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // FREQUENCY AND PHASE RESULTS
  always @(posedge clk) begin
    if (state == ST_FREQ_SCALE && scale_phase) begin
      done_freq   <= freq_rounded[FPROD_W-1:FREQ_SHIFT];
      even_low    <= {LRE_ACC_LOW_W{1'b0}};
      even_high   <= {ACC_HIGH_W{1'b0}};
      even_carry  <= 1'b0;
      odd_low     <= freq_rounded[FREQ_SHIFT+LRE_ACC_LOW_W-1:FREQ_SHIFT];
      odd_high    <= freq_rounded[FPROD_W-1:FREQ_SHIFT+LRE_ACC_LOW_W];
      odd_carry   <= 1'b0;
      phase_step2 <= {freq_rounded[FPROD_W-2:FREQ_SHIFT], 1'b0};
    end
    if (state == ST_PHASE) begin
      even_low   <= even_low_next[LRE_ACC_LOW_W-1:0];
      even_carry <= even_low_next[LRE_ACC_LOW_W];
      even_high  <= even_high + step2_high + {{(ACC_HIGH_W - 1) {1'b0}}, even_carry};
      odd_low    <= odd_low_next[LRE_ACC_LOW_W-1:0];
      odd_carry  <= odd_low_next[LRE_ACC_LOW_W];
      odd_high   <= odd_high + step2_high + {{(ACC_HIGH_W - 1) {1'b0}}, odd_carry};
    end
    if (state == ST_PHASE_ANGLE && cordic_done) begin
      done_phase <= phase_rounded[LRE_ANGLE_W-1:LRE_ANGLE_W-DBD_PHASE_W];
    end
  end

endmodule
