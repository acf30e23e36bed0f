// Signed multiplier split over two register stages on the halves of operand b.
module dbd_mult #(
    parameter A_W = 16,
    parameter B_W = 16
) (
    input  wire                      clk,
    input  wire signed [    A_W-1:0] a,
    input  wire signed [    B_W-1:0] b,
    output reg signed  [A_W+B_W-1:0] product
);

  localparam LOW_W = B_W / 2;
  localparam HIGH_W = B_W - LOW_W;
  localparam PROD_W = A_W + B_W;

  // PARTIAL PRODUCTS
  reg signed  [A_W+HIGH_W-1:0] high_q;
  reg signed  [   A_W+LOW_W:0] low_q;

  wire signed [    HIGH_W-1:0] b_high = $signed(b[B_W-1:LOW_W]);
  wire signed [       LOW_W:0] b_low = $signed({1'b0, b[LOW_W-1:0]});

  // Both operands are extended to the width of their product, as the assignment would extend them.
  wire signed [A_W+HIGH_W-1:0] a_high = $signed({{HIGH_W{a[A_W-1]}}, a});
  wire signed [A_W+HIGH_W-1:0] b_high_ext = $signed({{A_W{b_high[HIGH_W-1]}}, b_high});
  wire signed [   A_W+LOW_W:0] a_low = $signed({{(LOW_W + 1) {a[A_W-1]}}, a});
  wire signed [   A_W+LOW_W:0] b_low_ext = $signed({{A_W{1'b0}}, b_low});

  always @(posedge clk) begin
    high_q <= a_high * b_high_ext;
    low_q  <= a_low * b_low_ext;
  end

  // SUM
  wire signed [PROD_W-1:0] high_ext = $signed(
      {{(PROD_W - A_W - HIGH_W) {high_q[A_W+HIGH_W-1]}}, high_q}
  );
  wire signed [PROD_W-1:0] low_ext = $signed(
      {{(PROD_W - A_W - LOW_W - 1) {low_q[A_W+LOW_W]}}, low_q}
  );

  always @(posedge clk) begin
    product <= (high_ext <<< LOW_W) + low_ext;
  end

endmodule
