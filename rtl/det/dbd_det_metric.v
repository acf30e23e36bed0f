// Metric and threshold of the correlator: |C|^2 against eta P^2, both squared at full width.
module dbd_det_metric (
    input  wire               clk,
    input  wire signed [24:0] corr_re,
    input  wire signed [24:0] corr_im,
    input  wire        [24:0] power_s4,
    input  wire        [15:0] eta,
    output wire        [49:0] metric_d,
    output wire               pass_d
);

  `include "dbd_defs.vh"
  `include "dbd_det_defs.vh"

  localparam SQ_W = 2 * DET_C_W;

  // METRIC AND THRESHOLD
  // C and P are squared at full width so that low input levels keep their resolution. Every
  // product and sum is split so that no clock carries more than about 26 bits: a magnitude x is
  // squared as x_h^2 2^26 + x_h x_l 2^14 + x_l^2 with x = x_h 2^13 + x_l, and the wide sums are
  // added in parts with the carry registered between them.
  localparam MAG_W = DET_C_W;
  localparam XL_W = 13;
  localparam XH_W = MAG_W - XL_W;
  localparam LO_W = 26;
  localparam ETAP_W = SQ_W + 16;
  localparam PART_W = ETAP_W / 3;

  reg [15:0] eta_r;

  always @(posedge clk) begin
    eta_r <= eta;
  end

  function automatic [MAG_W-1:0] magnitude;
    input signed [DET_C_W-1:0] x;
    begin
      magnitude = x[DET_C_W-1] ? $unsigned(-x) : $unsigned(x);
    end
  endfunction

  // magnitudes, then the three partial products of each square
  reg [MAG_W-1:0] e4_mag[0:2];  // re, im, power
  reg [2*XH_W-1:0] e5_hh[0:2];
  reg [XH_W+XL_W-1:0] e5_hl[0:2];
  reg [2*XL_W-1:0] e5_ll[0:2];
  integer kq;

  always @(posedge clk) begin
    e4_mag[0] <= magnitude(corr_re);
    e4_mag[1] <= magnitude(corr_im);
    e4_mag[2] <= power_s4;
    for (kq = 0; kq < 3; kq = kq + 1) begin
      e5_hh[kq] <= e4_mag[kq][MAG_W-1:XL_W] * e4_mag[kq][MAG_W-1:XL_W];
      e5_hl[kq] <= {{(XL_W - XH_W) {1'b0}}, e4_mag[kq][MAG_W-1:XL_W]} * e4_mag[kq][XL_W-1:0];
      e5_ll[kq] <= e4_mag[kq][XL_W-1:0] * e4_mag[kq][XL_W-1:0];
    end
  end

  // G = re^2 + im^2 from four terms, reduced to two and added in two parts
  wire [SQ_W:0] g_a = {1'b0, e5_hh[0], e5_ll[0]};
  wire [SQ_W:0] g_b = {1'b0, e5_hh[1], e5_ll[1]};
  wire [SQ_W:0] g_c = {{(SQ_W + 1 - XH_W - XL_W - XL_W - 1) {1'b0}}, e5_hl[0], {(XL_W + 1) {1'b0}}};
  wire [SQ_W:0] g_d = {{(SQ_W + 1 - XH_W - XL_W - XL_W - 1) {1'b0}}, e5_hl[1], {(XL_W + 1) {1'b0}}};
  wire [SQ_W:0] g_s1 = g_a ^ g_b ^ g_c;
  wire [SQ_W:0] g_c1 = {
    ((g_a[SQ_W-1:0] & g_b[SQ_W-1:0]) | (g_a[SQ_W-1:0] & g_c[SQ_W-1:0]) | (g_b[SQ_W-1:0] & g_c[SQ_W-1:0])),
    1'b0
  };
  wire [SQ_W:0] g_s2 = g_s1 ^ g_c1 ^ g_d;
  wire [SQ_W:0] g_c2 = {
    ((g_s1[SQ_W-1:0] & g_c1[SQ_W-1:0]) | (g_s1[SQ_W-1:0] & g_d[SQ_W-1:0]) | (g_c1[SQ_W-1:0] & g_d[SQ_W-1:0])),
    1'b0
  };
  wire [LO_W:0] g_lo = {1'b0, g_s2[LO_W-1:0]} + {1'b0, g_c2[LO_W-1:0]};

  // P = power^2 from two terms, added in two parts
  wire [SQ_W-1:0] p_a = {e5_hh[2], e5_ll[2]};
  wire [SQ_W-1:0] p_b = {{(SQ_W - XH_W - XL_W - XL_W - 1) {1'b0}}, e5_hl[2], {(XL_W + 1) {1'b0}}};
  wire [LO_W:0] p_lo = {1'b0, p_a[LO_W-1:0]} + {1'b0, p_b[LO_W-1:0]};

  reg [LO_W-1:0] e6_g_lo;
  reg e6_g_cy;
  reg [SQ_W-LO_W:0] e6_g_s;
  reg [SQ_W-LO_W:0] e6_g_c;
  reg [LO_W-1:0] e6_p_lo;
  reg e6_p_cy;
  reg [SQ_W-LO_W-1:0] e6_p_a;
  reg [SQ_W-LO_W-1:0] e6_p_b;
  reg [DET_G_W-1:0] e7_g;
  reg [SQ_W-1:0] e7_p;

  wire [SQ_W-LO_W:0] g_hi = e6_g_s + e6_g_c + {{(SQ_W - LO_W) {1'b0}}, e6_g_cy};

  always @(posedge clk) begin
    e6_g_lo <= g_lo[LO_W-1:0];
    e6_g_cy <= g_lo[LO_W];
    e6_g_s  <= g_s2[SQ_W:LO_W];
    e6_g_c  <= g_c2[SQ_W:LO_W];
    e6_p_lo <= p_lo[LO_W-1:0];
    e6_p_cy <= p_lo[LO_W];
    e6_p_a  <= p_a[SQ_W-1:LO_W];
    e6_p_b  <= p_b[SQ_W-1:LO_W];
    e7_g    <= {g_hi[SQ_W-LO_W-1:0], e6_g_lo};
    e7_p    <= {e6_p_a + e6_p_b + {{(SQ_W - LO_W - 1) {1'b0}}, e6_p_cy}, e6_p_lo};
  end

  // eta P from four products of 25 x 8 bits, reduced to two and added in three parts
  localparam PH_W = SQ_W / 2;

  reg [PH_W+7:0] e8_t[0:3];  // P_l e_l, P_l e_h, P_h e_l, P_h e_h
  reg [DET_G_W-1:0] e8_g;

  always @(posedge clk) begin
    e8_t[0] <= e7_p[PH_W-1:0] * {{(PH_W - 8) {1'b0}}, eta_r[7:0]};
    e8_t[1] <= e7_p[PH_W-1:0] * {{(PH_W - 8) {1'b0}}, eta_r[15:8]};
    e8_t[2] <= e7_p[SQ_W-1:PH_W] * {{(PH_W - 8) {1'b0}}, eta_r[7:0]};
    e8_t[3] <= e7_p[SQ_W-1:PH_W] * {{(PH_W - 8) {1'b0}}, eta_r[15:8]};
    e8_g    <= e7_g;
  end

  wire [ETAP_W-1:0] t_a = {{(ETAP_W - PH_W - 8) {1'b0}}, e8_t[0]};
  wire [ETAP_W-1:0] t_b = {{(ETAP_W - PH_W - 16) {1'b0}}, e8_t[1], 8'd0};
  wire [ETAP_W-1:0] t_c = {{(ETAP_W - 2 * PH_W - 8) {1'b0}}, e8_t[2], {PH_W{1'b0}}};
  wire [ETAP_W-1:0] t_d = {e8_t[3], {(PH_W + 8) {1'b0}}};
  wire [ETAP_W-1:0] t_s1 = t_a ^ t_b ^ t_c;
  wire [ETAP_W-1:0] t_c1 = {
    ((t_a[ETAP_W-2:0] & t_b[ETAP_W-2:0]) | (t_a[ETAP_W-2:0] & t_c[ETAP_W-2:0]) | (t_b[ETAP_W-2:0] & t_c[ETAP_W-2:0])),
    1'b0
  };
  wire [ETAP_W-1:0] t_s2 = t_s1 ^ t_c1 ^ t_d;
  wire [ETAP_W-1:0] t_c2 = {
    ((t_s1[ETAP_W-2:0] & t_c1[ETAP_W-2:0]) | (t_s1[ETAP_W-2:0] & t_d[ETAP_W-2:0]) | (t_c1[ETAP_W-2:0] & t_d[ETAP_W-2:0])),
    1'b0
  };

  reg [ETAP_W-1:PART_W] e9_s;
  reg [ETAP_W-1:PART_W] e9_c;
  reg [PART_W-1:0] e9_lo;
  reg e9_cy;
  reg [DET_G_W-1:0] e9_g;
  reg [PART_W-1:0] e10_lo;
  reg [PART_W-1:0] e10_mid;
  reg e10_cy;
  reg [ETAP_W-1:2*PART_W] e10_s_hi;
  reg [ETAP_W-1:2*PART_W] e10_c_hi;
  reg [DET_G_W-1:0] e10_g;
  reg [DET_G_W-1:0] e11_t;
  reg [DET_G_W-1:0] e11_g;

  wire [PART_W:0] t_lo = {1'b0, t_s2[PART_W-1:0]} + {1'b0, t_c2[PART_W-1:0]};
  wire [PART_W:0] t_mid = {1'b0, e9_s[2*PART_W-1:PART_W]} + {1'b0, e9_c[2*PART_W-1:PART_W]}
                        + {{PART_W{1'b0}}, e9_cy};
  // The low part and the high words are carried a clock further, so that all three parts of
  // eta P^2 belong to the hypothesis whose middle part is in e10.
  wire [PART_W:0] t_hi = {1'b0, e10_s_hi} + {1'b0, e10_c_hi} + {{PART_W{1'b0}}, e10_cy};
  wire [ETAP_W-1:0] eta_p = {t_hi[PART_W-1:0], e10_mid, e10_lo};

  always @(posedge clk) begin
    e9_s     <= t_s2[ETAP_W-1:PART_W];
    e9_c     <= t_c2[ETAP_W-1:PART_W];
    e9_lo    <= t_lo[PART_W-1:0];
    e9_cy    <= t_lo[PART_W];
    e9_g     <= e8_g;
    e10_lo   <= e9_lo;
    e10_mid  <= t_mid[PART_W-1:0];
    e10_cy   <= t_mid[PART_W];
    e10_s_hi <= e9_s[ETAP_W-1:2*PART_W];
    e10_c_hi <= e9_c[ETAP_W-1:2*PART_W];
    e10_g    <= e9_g;
    e11_t    <= eta_p[ETAP_W-1:16];
    e11_g    <= e10_g;
  end

  // G >= T, compared in two halves
  localparam GH_W = DET_G_W / 2;

  reg e12_lo_ge;
  reg e12_hi_gt;
  reg e12_hi_eq;
  reg [DET_G_W-1:0] e12_g;

  always @(posedge clk) begin
    e12_lo_ge <= e11_g[GH_W-1:0] >= e11_t[GH_W-1:0];
    e12_hi_gt <= e11_g[DET_G_W-1:GH_W] > e11_t[DET_G_W-1:GH_W];
    e12_hi_eq <= e11_g[DET_G_W-1:GH_W] == e11_t[DET_G_W-1:GH_W];
    e12_g     <= e11_g;
  end

  assign pass_d   = e12_hi_gt || (e12_hi_eq && e12_lo_ge);
  assign metric_d = e12_g;

endmodule
