// Cubic Catmull-Rom interpolator of one component, ten clocks from samples to result.
module dbd_mf_farrow (
    input  wire        clk,
    input  wire [15:0] x_m1,
    input  wire [15:0] x_0,
    input  wire [15:0] x_1,
    input  wire [15:0] x_2,
    input  wire [15:0] mu,
    output reg  [15:0] y
);

  `include "dbd_defs.vh"
  `include "dbd_mf_defs.vh"

  localparam MU_S_W = MF_MU_W + 1;  // mu as a signed operand
  localparam P3_W = MF_D3_W + MU_S_W;
  localparam PH_W = MF_HORNER_W + MU_S_W;
  localparam Y2_W = MF_HORNER_W + 1;
  localparam signed [Y2_W-1:0] Y_MAX = {
    {(Y2_W - DBD_SAMP_W + 1) {1'b0}}, {(DBD_SAMP_W - 1) {1'b1}}
  };
  localparam signed [Y2_W-1:0] Y_MIN = $signed(
      {{(Y2_W - DBD_SAMP_W + 1) {1'b1}}, {(DBD_SAMP_W - 1) {1'b0}}}
  );

  // POLYNOMIAL COEFFICIENTS, TWICE THEIR VALUE
  wire signed [MF_D2_W-1:0] ex_m1 = $signed({{(MF_D2_W - DBD_SAMP_W) {x_m1[DBD_SAMP_W-1]}}, x_m1});
  wire signed [MF_D2_W-1:0] ex_0 = $signed({{(MF_D2_W - DBD_SAMP_W) {x_0[DBD_SAMP_W-1]}}, x_0});
  wire signed [MF_D2_W-1:0] ex_1 = $signed({{(MF_D2_W - DBD_SAMP_W) {x_1[DBD_SAMP_W-1]}}, x_1});
  wire signed [MF_D2_W-1:0] ex_2 = $signed({{(MF_D2_W - DBD_SAMP_W) {x_2[DBD_SAMP_W-1]}}, x_2});
  wire signed [MF_D2_W-1:0] d1_next = ex_1 - ex_m1;
  wire signed [MF_D2_W-1:0] d3_next = ex_2 - ex_m1 + (ex_0 - ex_1) + ((ex_0 - ex_1) <<< 1);
  wire signed [MF_D2_W-1:0] d2_next = (ex_m1 <<< 1) - (ex_0 <<< 2) - ex_0 + (ex_1 <<< 2) - ex_2;

  reg signed [MF_D1_W-1:0] d1_q[2:7];
  reg signed [MF_D2_W-1:0] d2_q[2:4];
  reg signed [MF_D3_W-1:0] d3_q;
  reg signed [DBD_SAMP_W-1:0] x0_q[2:10];
  reg [MF_MU_W-1:0] mu_q[2:8];

  integer k;
  always @(posedge clk) begin
    d1_q[2] <= $signed(d1_next[MF_D1_W-1:0]);
    d2_q[2] <= d2_next;
    d3_q    <= $signed(d3_next[MF_D3_W-1:0]);
    x0_q[2] <= $signed(x_0);
    mu_q[2] <= mu;
    for (k = 3; k <= 7; k = k + 1) begin
      d1_q[k] <= d1_q[k-1];
    end
    for (k = 3; k <= 4; k = k + 1) begin
      d2_q[k] <= d2_q[k-1];
    end
    for (k = 3; k <= 10; k = k + 1) begin
      x0_q[k] <= x0_q[k-1];
    end
    for (k = 3; k <= 8; k = k + 1) begin
      mu_q[k] <= mu_q[k-1];
    end
  end

  // MU TIMES D3
  wire signed [P3_W-1:0] prod3;

  dbd_mult #(
      .A_W(MF_D3_W),
      .B_W(MU_S_W)
  ) u_mult3 (
      .clk    (clk),
      .a      (d3_q),
      .b      ($signed({1'b0, mu_q[2]})),
      .product(prod3)
  );

  wire signed [P3_W-1:0] round3 = prod3 + (1 <<< (MF_FAR_SHIFT - 1));
  wire signed [MF_HORNER_W-1:0] a_next = d2_q[4] + $signed(round3[P3_W-1:MF_FAR_SHIFT]);
  reg signed [MF_HORNER_W-1:0] a_q;

  always @(posedge clk) begin
    a_q <= a_next;
  end

  // MU TIMES A
  wire signed [PH_W-1:0] prod2;

  dbd_mult #(
      .A_W(MF_HORNER_W),
      .B_W(MU_S_W)
  ) u_mult2 (
      .clk    (clk),
      .a      (a_q),
      .b      ($signed({1'b0, mu_q[5]})),
      .product(prod2)
  );

  wire signed [PH_W-1:0] round2 = prod2 + (1 <<< (MF_FAR_SHIFT - 1));
  wire signed [MF_HORNER_W-1:0] b_next = $signed(
      {{(MF_HORNER_W - MF_D1_W) {d1_q[7][MF_D1_W-1]}}, d1_q[7]}
  ) + $signed(
      round2[MF_FAR_SHIFT+MF_HORNER_W-1:MF_FAR_SHIFT]
  );
  reg signed [MF_HORNER_W-1:0] b_q;

  always @(posedge clk) begin
    b_q <= b_next;
  end

  // MU TIMES B AND THE RESULT
  wire signed [PH_W-1:0] prod1;

  dbd_mult #(
      .A_W(MF_HORNER_W),
      .B_W(MU_S_W)
  ) u_mult1 (
      .clk    (clk),
      .a      (b_q),
      .b      ($signed({1'b0, mu_q[8]})),
      .product(prod1)
  );

  wire signed [PH_W-1:0] round1 = prod1 + (1 <<< (MF_FAR_SHIFT - 1));
  wire signed [Y2_W-1:0] twice_y = $signed(
      {{(Y2_W - DBD_SAMP_W - 1) {x0_q[10][DBD_SAMP_W-1]}}, x0_q[10], 1'b1}
  ) + $signed(
      round1[MF_FAR_SHIFT+Y2_W-1:MF_FAR_SHIFT]
  );
  wire signed [Y2_W-1:0] half_y = twice_y >>> 1;

  always @(posedge clk) begin
    y <= (half_y > Y_MAX) ? Y_MAX[DBD_SAMP_W-1:0] : (half_y < Y_MIN) ? Y_MIN[DBD_SAMP_W-1:0] : half_y[DBD_SAMP_W-1:0];
  end

endmodule
