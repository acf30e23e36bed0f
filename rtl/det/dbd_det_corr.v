// Differential unique-word correlator, one hypothesis per clock, with the power-normalized threshold.
module dbd_det_corr (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            clear,
    input  wire            in_valid,
    input  wire [    15:0] in_i,
    input  wire [    15:0] in_q,
    input  wire [     9:0] in_tau,
    input  wire            in_last,
    input  wire [2*95-1:0] coef_m,
    input  wire [  95-1:0] coef_en,
    input  wire [     6:0] l0,
    input  wire [    15:0] eta,
    output reg             out_valid,
    output reg  [     9:0] out_tau,
    output reg  [    49:0] out_g,
    output reg             out_pass,
    output reg             out_last
);

  `include "dbd_defs.vh"
  `include "dbd_det_defs.vh"

  localparam PROD_W = 32;
  localparam SUM_W = 33;
  localparam A_W = 18;
  localparam G1_W = DET_D_W + 2;
  localparam G2_W = DET_D_W + 4;
  localparam NG1 = (DET_TAPS + 1) / 4;
  localparam NG2 = NG1 / 4;
  localparam SQ_W = 2 * DET_C_W;
  localparam STAGES = 15;

  integer                      k;
  integer                      kt;
  integer                      k2;
  integer                      k3;

  // SIDE BAND
  reg         [    STAGES-1:0] valid_pipe;
  reg         [    STAGES-1:0] last_pipe;
  reg         [ DET_TAU_W-1:0] tau_pipe   [0:STAGES-1];

  // HISTORY AND PRODUCTS
  reg signed  [DBD_SAMP_W-1:0] hist1_i;
  reg signed  [DBD_SAMP_W-1:0] hist1_q;
  reg signed  [DBD_SAMP_W-1:0] hist2_i;
  reg signed  [DBD_SAMP_W-1:0] hist2_q;
  reg         [           1:0] seen;
  wire signed [    PROD_W-1:0] prod_ii;
  wire signed [    PROD_W-1:0] prod_qq;
  wire signed [    PROD_W-1:0] prod_qi;
  wire signed [    PROD_W-1:0] prod_iq;

  // The input sample is registered first, so the products start from flops.
  reg                          r_valid;
  reg signed  [DBD_SAMP_W-1:0] r_i;
  reg signed  [DBD_SAMP_W-1:0] r_q;
  reg         [ DET_TAU_W-1:0] r_tau;
  reg                          r_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      r_last  <= 1'b0;
    end else begin
      r_valid <= in_valid && !clear;
      r_last  <= in_last;
    end
  end

  always @(posedge clk) begin
    r_i   <= $signed(in_i);
    r_q   <= $signed(in_q);
    r_tau <= in_tau;
  end

  wire take = r_valid && seen == 2'd2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 2'd0;
    end else if (clear) begin
      seen <= 2'd0;
    end else if (r_valid && seen != 2'd2) begin
      seen <= seen + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (r_valid) begin
      hist1_i <= r_i;
      hist1_q <= r_q;
      hist2_i <= hist1_i;
      hist2_q <= hist1_q;
    end
  end

  // The products take two clocks, so the differential sample is written at stage 1.
  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(DBD_SAMP_W)
  ) u_mult_ii (
      .clk    (clk),
      .a      (hist2_i),
      .b      (r_i),
      .product(prod_ii)
  );

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(DBD_SAMP_W)
  ) u_mult_qq (
      .clk    (clk),
      .a      (hist2_q),
      .b      (r_q),
      .product(prod_qq)
  );

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(DBD_SAMP_W)
  ) u_mult_qi (
      .clk    (clk),
      .a      (hist2_q),
      .b      (r_i),
      .product(prod_qi)
  );

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(DBD_SAMP_W)
  ) u_mult_iq (
      .clk    (clk),
      .a      (hist2_i),
      .b      (r_q),
      .product(prod_iq)
  );

  // DIFFERENTIAL SAMPLE
  // The shift to 18 bits rounds to nearest, because a floor would add a coherent bias to the correlation.
  localparam signed [SUM_W-1:0] D_HALF = 1 <<< (DET_D_SHIFT - 1);

  wire signed [SUM_W-1:0] sum_re = prod_ii + prod_qq + D_HALF;
  wire signed [SUM_W-1:0] sum_im = prod_qi - prod_iq + D_HALF;
  wire signed [SUM_W-DET_D_SHIFT-1:0] shr_re = $signed(sum_re[SUM_W-1:DET_D_SHIFT]);
  wire signed [SUM_W-DET_D_SHIFT-1:0] shr_im = $signed(sum_im[SUM_W-1:DET_D_SHIFT]);

  function automatic [DET_D_W-1:0] clamp_d;
    input signed [SUM_W-DET_D_SHIFT-1:0] x;
    begin
      if (x > DET_D_MAX) begin
        clamp_d = DET_D_MAX[DET_D_W-1:0];
      end else if (x < -DET_D_MAX) begin
        clamp_d = -DET_D_MAX[DET_D_W-1:0];
      end else begin
        clamp_d = x[DET_D_W-1:0];
      end
    end
  endfunction

  reg [2*DET_D_W-1:0] dline[0:DET_DLINE-1];  // {im, re}, d(n + m) at m

  always @(posedge clk) begin
    if (clear) begin
      for (k = 0; k < DET_DLINE; k = k + 1) begin
        dline[k] <= {2 * DET_D_W{1'b0}};
      end
    end else if (valid_pipe[1]) begin
      dline[0] <= {clamp_d(shr_im), clamp_d(shr_re)};
      for (k = 1; k < DET_DLINE; k = k + 1) begin
        dline[k] <= dline[k-1];
      end
    end
  end

  // POWER
  function automatic [A_W-1:0] approx_abs;
    input [2*DET_D_W-1:0] d;
    reg [DET_D_W-1:0] ax;
    reg [DET_D_W-1:0] ay;
    begin
      ax = d[DET_D_W-1] ? -d[DET_D_W-1:0] : d[DET_D_W-1:0];
      ay = d[2*DET_D_W-1] ? -d[2*DET_D_W-1:DET_D_W] : d[2*DET_D_W-1:DET_D_W];
      approx_abs = (ax > ay) ? ({1'b0, ax[DET_D_W-2:0]} + {2'b00, ay[DET_D_W-2:1]})
                             : ({1'b0, ay[DET_D_W-2:0]} + {2'b00, ax[DET_D_W-2:1]});
    end
  endfunction

  // The tap leaving the power window is picked by a one-hot register decoded from l0, so l0
  // does not drive the whole delay line mux. The register lags l0 by one clock, which is safe
  // because l0 only changes at a clear and the first power update comes clocks later.
  localparam NDROP = (DET_DLINE + 1) / 2;

  reg     [    NDROP-1:0] drop_hot;
  reg     [2*DET_D_W-1:0] drop_d;
  reg     [    NDROP-1:0] drop_bit;
  integer                 kd;
  integer                 kb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_hot <= {NDROP{1'b0}};
    end else begin
      for (kd = 0; kd < NDROP; kd = kd + 1) begin
        drop_hot[kd] <= l0 == kd[6:0] + 7'd1;
      end
    end
  end

  always @(*) begin
    for (kb = 0; kb < 2 * DET_D_W; kb = kb + 1) begin
      for (kd = 0; kd < NDROP; kd = kd + 1) begin
        drop_bit[kd] = dline[2*kd][kb];
      end
      drop_d[kb] = |(drop_hot & drop_bit);
    end
  end

  // The two magnitudes are registered first, then their difference, and the sum is updated a
  // clock later, so the accumulator adds two operands only.
  reg [A_W-1:0] mag_new;
  reg [A_W-1:0] mag_drop;
  reg [A_W:0] power_step;  // signed
  reg [DET_C_W-1:0] power_even;
  reg [DET_C_W-1:0] power_odd;
  reg parity;
  wire [DET_C_W-1:0] power_old = parity ? power_odd : power_even;
  wire [DET_C_W-1:0] power_new = power_old + {{(DET_C_W - A_W - 1) {power_step[A_W]}}, power_step};

  always @(posedge clk) begin
    mag_new    <= approx_abs(dline[0]);
    mag_drop   <= approx_abs(drop_d);
    power_step <= {1'b0, mag_new} - {1'b0, mag_drop};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_even <= {DET_C_W{1'b0}};
      power_odd  <= {DET_C_W{1'b0}};
      parity     <= 1'b0;
    end else if (clear) begin
      power_even <= {DET_C_W{1'b0}};
      power_odd  <= {DET_C_W{1'b0}};
      parity     <= 1'b0;
    end else if (valid_pipe[4]) begin
      parity <= !parity;
      if (parity) begin
        power_odd <= power_new;
      end else begin
        power_even <= power_new;
      end
    end
  end

  // CORRELATION TERMS
  reg [2*DET_D_W-1:0] term[0:DET_TAPS];

  always @(*) begin
    for (kt = 0; kt < DET_TAPS; kt = kt + 1) begin
      if (!coef_en[kt]) begin
        term[kt] = {2 * DET_D_W{1'b0}};
      end else begin
        case (coef_m[2*kt+:2])
          2'd0: term[kt] = dline[2*kt];
          2'd1: term[kt] = {-dline[2*kt][DET_D_W-1:0], dline[2*kt][2*DET_D_W-1:DET_D_W]};
          2'd2: term[kt] = {-dline[2*kt][2*DET_D_W-1:DET_D_W], -dline[2*kt][DET_D_W-1:0]};
          default: term[kt] = {dline[2*kt][DET_D_W-1:0], -dline[2*kt][2*DET_D_W-1:DET_D_W]};
        endcase
      end
    end
    term[DET_TAPS] = {2 * DET_D_W{1'b0}};
  end

  // ADDER TREE
  reg signed [G1_W-1:0] grp1_re[0:NG1-1];
  reg signed [G1_W-1:0] grp1_im[0:NG1-1];
  reg signed [G2_W-1:0] grp2_re[0:NG2-1];
  reg signed [G2_W-1:0] grp2_im[0:NG2-1];
  reg signed [DET_C_W-1:0] corr_re;
  reg signed [DET_C_W-1:0] corr_im;
  reg [DET_C_W-1:0] power_s4;

  function automatic signed [G1_W-1:0] ext_term;
    input [DET_D_W-1:0] x;
    begin
      ext_term = $signed({{(G1_W - DET_D_W) {x[DET_D_W-1]}}, x});
    end
  endfunction

  function automatic signed [G2_W-1:0] ext_grp1;
    input signed [G1_W-1:0] x;
    begin
      ext_grp1 = $signed({{(G2_W - G1_W) {x[G1_W-1]}}, x});
    end
  endfunction

  function automatic signed [DET_C_W-1:0] ext_grp2;
    input signed [G2_W-1:0] x;
    begin
      ext_grp2 = $signed({{(DET_C_W - G2_W) {x[G2_W-1]}}, x});
    end
  endfunction

  reg signed [DET_C_W-1:0] corr_re_sum;
  reg signed [DET_C_W-1:0] corr_im_sum;
  integer k4;

  always @(*) begin
    corr_re_sum = {DET_C_W{1'b0}};
    corr_im_sum = {DET_C_W{1'b0}};
    for (k4 = 0; k4 < NG2; k4 = k4 + 1) begin
      corr_re_sum = corr_re_sum + ext_grp2(grp2_re[k4]);
      corr_im_sum = corr_im_sum + ext_grp2(grp2_im[k4]);
    end
  end

  always @(posedge clk) begin
    for (k2 = 0; k2 < NG1; k2 = k2 + 1) begin
      grp1_re[k2] <= ext_term(
          term[4*k2][DET_D_W-1:0]
      ) + ext_term(
          term[4*k2+1][DET_D_W-1:0]
      ) + ext_term(
          term[4*k2+2][DET_D_W-1:0]
      ) + ext_term(
          term[4*k2+3][DET_D_W-1:0]
      );
      grp1_im[k2] <= ext_term(
          term[4*k2][2*DET_D_W-1:DET_D_W]
      ) + ext_term(
          term[4*k2+1][2*DET_D_W-1:DET_D_W]
      ) + ext_term(
          term[4*k2+2][2*DET_D_W-1:DET_D_W]
      ) + ext_term(
          term[4*k2+3][2*DET_D_W-1:DET_D_W]
      );
    end
    for (k2 = 0; k2 < NG2; k2 = k2 + 1) begin
      grp2_re[k2] <= ext_grp1(
          grp1_re[4*k2]
      ) + ext_grp1(
          grp1_re[4*k2+1]
      ) + ext_grp1(
          grp1_re[4*k2+2]
      ) + ext_grp1(
          grp1_re[4*k2+3]
      );
      grp2_im[k2] <= ext_grp1(
          grp1_im[4*k2]
      ) + ext_grp1(
          grp1_im[4*k2+1]
      ) + ext_grp1(
          grp1_im[4*k2+2]
      ) + ext_grp1(
          grp1_im[4*k2+3]
      );
    end
    corr_re  <= corr_re_sum;
    corr_im  <= corr_im_sum;
    power_s4 <= power_new;
  end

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

  wire pass_d = e12_hi_gt || (e12_hi_eq && e12_lo_ge);
  wire [DET_G_W-1:0] metric_d = e12_g;

  // TAPS LEFT OUT
  // A layout build with a shorter correlator does not read the coefficients of the missing taps.
  localparam PORT_TAPS = DBD_UW_MAX - 1;

  generate
    if (DET_TAPS < PORT_TAPS) begin : g_left_out
      wire unused_coef = &{1'b0, coef_m[2*PORT_TAPS-1:2*DET_TAPS], coef_en[PORT_TAPS-1:DET_TAPS]};
    end
  endgenerate

  // PIPELINE CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {STAGES{1'b0}};
      last_pipe  <= {STAGES{1'b0}};
      out_valid  <= 1'b0;
      out_last   <= 1'b0;
      out_pass   <= 1'b0;
      out_g      <= {DET_G_W{1'b0}};
      out_tau    <= {DET_TAU_W{1'b0}};
      for (k3 = 0; k3 < STAGES; k3 = k3 + 1) begin
        tau_pipe[k3] <= {DET_TAU_W{1'b0}};
      end
    end else begin
      valid_pipe  <= {valid_pipe[STAGES-2:0], take && !clear};
      last_pipe   <= {last_pipe[STAGES-2:0], r_last};
      tau_pipe[0] <= r_tau;
      for (k3 = 1; k3 < STAGES; k3 = k3 + 1) begin
        tau_pipe[k3] <= tau_pipe[k3-1];
      end
      out_valid <= valid_pipe[STAGES-1];
      out_last  <= last_pipe[STAGES-1] && valid_pipe[STAGES-1];
      out_tau   <= tau_pipe[STAGES-1];
      out_g     <= metric_d;
      out_pass  <= pass_d;
    end
  end

endmodule
