// Product of a and the conjugate of b on four two-stage multipliers, with unregistered sums.
module dbd_lre_conj_mult #(
    parameter A_W   = 10,
    parameter B_W   = 16,
    parameter SUM_W = 27
) (
    input  wire                    clk,
    input  wire signed [  A_W-1:0] a_re,
    input  wire signed [  A_W-1:0] a_im,
    input  wire signed [  B_W-1:0] b_re,
    input  wire signed [  B_W-1:0] b_im,
    output wire signed [SUM_W-1:0] prod_re,
    output wire signed [SUM_W-1:0] prod_im
);

  localparam PROD_W = A_W + B_W;

  // PRODUCTS
  wire signed [PROD_W-1:0] re_re;
  wire signed [PROD_W-1:0] im_im;
  wire signed [PROD_W-1:0] im_re;
  wire signed [PROD_W-1:0] re_im;

  dbd_mult #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_re_re (
      .clk    (clk),
      .a      (a_re),
      .b      (b_re),
      .product(re_re)
  );

  dbd_mult #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_im_im (
      .clk    (clk),
      .a      (a_im),
      .b      (b_im),
      .product(im_im)
  );

  dbd_mult #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_im_re (
      .clk    (clk),
      .a      (a_im),
      .b      (b_re),
      .product(im_re)
  );

  dbd_mult #(
      .A_W(A_W),
      .B_W(B_W)
  ) u_re_im (
      .clk    (clk),
      .a      (a_re),
      .b      (b_im),
      .product(re_im)
  );

  // SUMS
  wire signed [SUM_W-1:0] re_re_wide = $signed({{(SUM_W - PROD_W) {re_re[PROD_W-1]}}, re_re});
  wire signed [SUM_W-1:0] im_im_wide = $signed({{(SUM_W - PROD_W) {im_im[PROD_W-1]}}, im_im});
  wire signed [SUM_W-1:0] im_re_wide = $signed({{(SUM_W - PROD_W) {im_re[PROD_W-1]}}, im_re});
  wire signed [SUM_W-1:0] re_im_wide = $signed({{(SUM_W - PROD_W) {re_im[PROD_W-1]}}, re_im});

  assign prod_re = re_re_wide + im_im_wide;
  assign prod_im = im_re_wide - re_im_wide;

endmodule
