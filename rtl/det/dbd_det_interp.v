// Cubic interpolator producing the on-time and mid-point samples of one symbol per clock.
module dbd_det_interp (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         in_valid,
    input  wire [159:0] in_samples,
    input  wire [  5:0] in_mu,
    output reg          out_valid,
    output reg  [ 15:0] out_y_i,
    output reg  [ 15:0] out_y_q,
    output reg  [ 15:0] out_h_i,
    output reg  [ 15:0] out_h_q
);

  `include "dbd_defs.vh"
  `include "dbd_det_defs.vh"

  localparam PROD_W = DBD_SAMP_W + DET_COEF_W;
  localparam ACC_W = PROD_W + 2;
  localparam NTAP = 4;


  // COEFFICIENTS
  // The samples arrive a clock after mu, so the weights are registered to meet them.
  wire [NTAP*DET_COEF_W-1:0] rom_coef;
  reg  [NTAP*DET_COEF_W-1:0] coef;
  reg                        s_valid;

  dbd_det_interp_rom u_rom (
      .mu  (in_mu),
      .coef(rom_coef)
  );

  always @(posedge clk) begin
    coef <= rom_coef;
  end

  // PRODUCTS
  // Sample s of in_samples is r(n - 2 + s), one clock after in_valid. The on-time point uses
  // s = 1..4, the mid-point s = 0..3. Each product takes two clocks.
  wire signed [PROD_W-1:0] prod_yi [0:NTAP-1];
  wire signed [PROD_W-1:0] prod_yq [0:NTAP-1];
  reg                      m_valid;
  reg                      a_valid;

  genvar gt;
  generate
    for (gt = 0; gt < NTAP; gt = gt + 1) begin : g_tap
      wire signed [DET_COEF_W-1:0] weight = $signed(coef[gt*DET_COEF_W+:DET_COEF_W]);
      wire signed [DBD_SAMP_W-1:0] on_i = $signed(in_samples[(gt+1)*DET_SAMPLE_W+:DBD_SAMP_W]);
      wire signed [DBD_SAMP_W-1:0] on_q = $signed(
          in_samples[(gt+1)*DET_SAMPLE_W+DBD_SAMP_W+:DBD_SAMP_W]
      );

      dbd_mult #(
          .A_W(DET_COEF_W),
          .B_W(DBD_SAMP_W)
      ) u_mult_yi (
          .clk    (clk),
          .a      (weight),
          .b      (on_i),
          .product(prod_yi[gt])
      );

      dbd_mult #(
          .A_W(DET_COEF_W),
          .B_W(DBD_SAMP_W)
      ) u_mult_yq (
          .clk    (clk),
          .a      (weight),
          .b      (on_q),
          .product(prod_yq[gt])
      );
    end
  endgenerate

  // SUMS
  function automatic signed [ACC_W-1:0] ext;
    input signed [PROD_W-1:0] x;
    begin
      ext = $signed({{(ACC_W - PROD_W) {x[PROD_W-1]}}, x});
    end
  endfunction

  localparam signed [ACC_W-1:0] HALF = 1 <<< (DET_COEF_FRAC - 1);

  reg signed [ACC_W-1:0] acc_yi;
  reg signed [ACC_W-1:0] acc_yq;
  reg                    b_valid;

  always @(posedge clk) begin
    acc_yi <= ext(prod_yi[0]) + ext(prod_yi[1]) + ext(prod_yi[2]) + ext(prod_yi[3]) + HALF;
    acc_yq <= ext(prod_yq[0]) + ext(prod_yq[1]) + ext(prod_yq[2]) + ext(prod_yq[3]) + HALF;
  end

  // ROUND AND SATURATE
  function automatic [DBD_SAMP_W-1:0] round_sat;
    input signed [ACC_W-1:0] acc;
    reg signed [ACC_W-DET_COEF_FRAC-1:0] shifted;
    begin
      shifted = $signed(acc[ACC_W-1:DET_COEF_FRAC]);
      if (shifted > 32767) begin
        round_sat = 16'h7fff;
      end else if (shifted < -32768) begin
        round_sat = 16'h8000;
      end else begin
        round_sat = shifted[DBD_SAMP_W-1:0];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_valid   <= 1'b0;
      m_valid   <= 1'b0;
      a_valid   <= 1'b0;
      b_valid   <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      s_valid   <= in_valid;
      m_valid   <= s_valid;
      a_valid   <= m_valid;
      b_valid   <= a_valid;
      out_valid <= b_valid;
    end
  end

  always @(posedge clk) begin
    out_y_i <= round_sat(acc_yi);
    out_y_q <= round_sat(acc_yq);
  end

  // MID-POINT
  // The same products, sum and rounding as the on-time point, on the samples one earlier. A
  // layout build may leave it out, and its outputs are then zero.
  generate
    if (DET_POINTS > 1) begin : g_mid
      wire signed [PROD_W-1:0] prod_hi[0:NTAP-1];
      wire signed [PROD_W-1:0] prod_hq[0:NTAP-1];
      reg signed  [ ACC_W-1:0] acc_hi;
      reg signed  [ ACC_W-1:0] acc_hq;

      for (gt = 0; gt < NTAP; gt = gt + 1) begin : g_mid_tap
        wire signed [DET_COEF_W-1:0] weight = $signed(coef[gt*DET_COEF_W+:DET_COEF_W]);
        wire signed [DBD_SAMP_W-1:0] mid_i = $signed(in_samples[gt*DET_SAMPLE_W+:DBD_SAMP_W]);
        wire signed [DBD_SAMP_W-1:0] mid_q = $signed(
            in_samples[gt*DET_SAMPLE_W+DBD_SAMP_W+:DBD_SAMP_W]
        );

        dbd_mult #(
            .A_W(DET_COEF_W),
            .B_W(DBD_SAMP_W)
        ) u_mult_hi (
            .clk    (clk),
            .a      (weight),
            .b      (mid_i),
            .product(prod_hi[gt])
        );

        dbd_mult #(
            .A_W(DET_COEF_W),
            .B_W(DBD_SAMP_W)
        ) u_mult_hq (
            .clk    (clk),
            .a      (weight),
            .b      (mid_q),
            .product(prod_hq[gt])
        );
      end

      always @(posedge clk) begin
        acc_hi  <= ext(prod_hi[0]) + ext(prod_hi[1]) + ext(prod_hi[2]) + ext(prod_hi[3]) + HALF;
        acc_hq  <= ext(prod_hq[0]) + ext(prod_hq[1]) + ext(prod_hq[2]) + ext(prod_hq[3]) + HALF;
        out_h_i <= round_sat(acc_hi);
        out_h_q <= round_sat(acc_hq);
      end
    end else begin : g_no_mid
      wire unused_first = &{1'b0, in_samples[DET_SAMPLE_W-1:0]};

      always @(posedge clk) begin
        out_h_i <= {DBD_SAMP_W{1'b0}};
        out_h_q <= {DBD_SAMP_W{1'b0}};
      end
    end
  endgenerate

endmodule
