// Tap array of the correlator: differential samples, their delay line, the power window and the correlation sum.
module dbd_det_taps (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   clear,
    input  wire                   in_valid,
    input  wire signed [    15:0] in_i,
    input  wire signed [    15:0] in_q,
    input  wire                   shift,
    input  wire                   accumulate,
    input  wire        [2*95-1:0] coef_m,
    input  wire        [  95-1:0] coef_en,
    input  wire        [     6:0] l0,
    output reg signed  [    24:0] corr_re,
    output reg signed  [    24:0] corr_im,
    output reg         [    24:0] power_s4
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

  integer                      k;
  integer                      kt;
  integer                      k2;

  // HISTORY AND PRODUCTS
  reg signed  [DBD_SAMP_W-1:0] hist1_i;
  reg signed  [DBD_SAMP_W-1:0] hist1_q;
  reg signed  [DBD_SAMP_W-1:0] hist2_i;
  reg signed  [DBD_SAMP_W-1:0] hist2_q;
  wire signed [    PROD_W-1:0] prod_ii;
  wire signed [    PROD_W-1:0] prod_qq;
  wire signed [    PROD_W-1:0] prod_qi;
  wire signed [    PROD_W-1:0] prod_iq;

  always @(posedge clk) begin
    if (in_valid) begin
      hist1_i <= in_i;
      hist1_q <= in_q;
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
      .b      (in_i),
      .product(prod_ii)
  );

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(DBD_SAMP_W)
  ) u_mult_qq (
      .clk    (clk),
      .a      (hist2_q),
      .b      (in_q),
      .product(prod_qq)
  );

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(DBD_SAMP_W)
  ) u_mult_qi (
      .clk    (clk),
      .a      (hist2_q),
      .b      (in_i),
      .product(prod_qi)
  );

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(DBD_SAMP_W)
  ) u_mult_iq (
      .clk    (clk),
      .a      (hist2_i),
      .b      (in_q),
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
    end else if (shift) begin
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
    end else if (accumulate) begin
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

  // TAPS LEFT OUT
  // A layout build with a shorter correlator does not read the coefficients of the missing taps.
  localparam PORT_TAPS = DBD_UW_MAX - 1;

  generate
    if (DET_TAPS < PORT_TAPS) begin : g_left_out
      wire unused_coef = &{1'b0, coef_m[2*PORT_TAPS-1:2*DET_TAPS], coef_en[PORT_TAPS-1:DET_TAPS]};
    end
  endgenerate

endmodule
