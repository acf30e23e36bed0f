// Peak of the window metric and its fractional timing, from the parabola quotient and the offset table.
module dbd_det_peak (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        clear,
    input  wire        in_valid,
    input  wire [ 9:0] in_tau,
    input  wire [49:0] in_g,
    input  wire        in_pass,
    input  wire [ 4:0] win,
    input  wire        div_go,
    output reg         best_valid,
    output reg  [ 9:0] best_tau,
    output reg         f4_neg,
    output reg         f4_zero,
    output wire        frac_clamp,
    output wire        div_done,
    output wire [ 7:0] div_q
);

  `include "dbd_defs.vh"
  `include "dbd_det_defs.vh"

  // PEAK
  wire signed [DET_TAU_W-1:0] tau_s = $signed(in_tau);
  wire signed [DET_TAU_W-1:0] win2 = $signed({{(DET_TAU_W - DBD_WIN_W - 1) {1'b0}}, win, 1'b0});
  wire                        in_range = (tau_s <= win2) && (tau_s >= -win2);
  wire                        candidate = in_valid && in_range && in_pass;

  reg         [  DET_G_W-1:0] best_a;
  reg         [  DET_G_W-1:0] best_b;
  reg         [  DET_G_W-1:0] best_c;
  reg                         capture_a;
  reg         [  DET_G_W-1:0] prev_g;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid <= 1'b0;
      capture_a  <= 1'b0;
    end else if (clear) begin
      best_valid <= 1'b0;
      capture_a  <= 1'b0;
    end else if (in_valid) begin
      if (candidate && (!best_valid || in_g >= best_b)) begin
        best_valid <= 1'b1;
        capture_a  <= 1'b1;
      end else begin
        capture_a <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      prev_g <= in_g;
      if (candidate && (!best_valid || in_g >= best_b)) begin
        best_b   <= in_g;
        best_c   <= prev_g;
        best_tau <= in_tau;
      end else if (capture_a) begin
        best_a <= in_g;
      end
    end
  end

  // FRACTION
  // The terms of the fraction are summed over six clocks from the final peak registers, each
  // clock carrying at most 27 bits, because a 54-bit carry does not fit in one clock.
  localparam HALF_W = DET_DIV_W / 2;

  wire [DET_DIV_W-1:0] term_a = {4'd0, best_a};
  wire [DET_DIV_W-1:0] term_b4 = {2'd0, best_b, 2'd0};
  wire [DET_DIV_W-1:0] term_c = {4'd0, best_c};

  reg [HALF_W-1:0] f1_num_lo;  // c - a and a + c, low halves
  reg f1_num_cy;
  reg [HALF_W-1:0] f1_sum_lo;
  reg f1_sum_cy;
  reg [DET_DIV_W-1:0] f2_num;  // c - a
  reg [DET_DIV_W-1:0] f2_sum2;  // 2 (a + c)
  reg [HALF_W-1:0] f3_den_lo;
  reg f3_den_cy;
  reg [HALF_W-1:0] f3_neg_lo;
  reg f3_neg_cy;
  reg [DET_DIV_W-1:0] f4_den2;
  reg [DET_DIV_W-1:0] f4_abs;
  reg f5_cmp_cy;
  reg f5_den_pos;
  reg [HALF_W-1:0] f5_den2_hi;
  reg [HALF_W-1:0] f5_abs2_hi;
  reg f6_clamp;

  wire [HALF_W:0] num_lo = {1'b0, term_c[HALF_W-1:0]} + {1'b0, ~term_a[HALF_W-1:0]} + 1'b1;
  wire [HALF_W:0] sum_lo = {1'b0, term_c[HALF_W-1:0]} + {1'b0, term_a[HALF_W-1:0]};
  wire [HALF_W-1:0] num_hi = term_c[DET_DIV_W-1:HALF_W] + ~term_a[DET_DIV_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, f1_num_cy};
  wire [HALF_W-1:0] sum_hi = term_c[DET_DIV_W-1:HALF_W] + term_a[DET_DIV_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, f1_sum_cy};
  wire [HALF_W:0] den_lo = {1'b0, term_b4[HALF_W-1:0]} + {1'b0, ~f2_sum2[HALF_W-1:0]} + 1'b1;
  wire [HALF_W:0] neg_lo = {1'b0, ~f2_num[HALF_W-1:0]} + 1'b1;
  wire [HALF_W-1:0] den_hi = term_b4[DET_DIV_W-1:HALF_W] + ~f2_sum2[DET_DIV_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, f3_den_cy};
  wire [HALF_W-1:0] neg_hi = ~f2_num[DET_DIV_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, f3_neg_cy};
  wire [DET_DIV_W-1:0] abs2 = {f4_abs[DET_DIV_W-2:0], 1'b0};
  wire [HALF_W:0] cmp_lo = {1'b0, abs2[HALF_W-1:0]} + {1'b0, ~f4_den2[HALF_W-1:0]} + 1'b1;
  wire [HALF_W:0] cmp_hi = {1'b0, f5_abs2_hi} + {1'b0, ~f5_den2_hi} + {{HALF_W{1'b0}}, f5_cmp_cy};

  always @(posedge clk) begin
    f1_num_lo  <= num_lo[HALF_W-1:0];
    f1_num_cy  <= num_lo[HALF_W];
    f1_sum_lo  <= sum_lo[HALF_W-1:0];
    f1_sum_cy  <= sum_lo[HALF_W];
    f2_num     <= {num_hi, f1_num_lo};
    f2_sum2    <= {sum_hi[HALF_W-2:0], f1_sum_lo, 1'b0};
    f3_den_lo  <= den_lo[HALF_W-1:0];
    f3_den_cy  <= den_lo[HALF_W];
    f3_neg_lo  <= neg_lo[HALF_W-1:0];
    f3_neg_cy  <= neg_lo[HALF_W];
    f4_den2    <= {den_hi, f3_den_lo};
    f4_abs     <= f2_num[DET_DIV_W-1] ? {neg_hi, f3_neg_lo} : f2_num;
    f4_neg     <= f2_num[DET_DIV_W-1];
    f4_zero    <= f2_num == {DET_DIV_W{1'b0}};
    f5_cmp_cy  <= cmp_lo[HALF_W];
    f5_den_pos <= !f4_den2[DET_DIV_W-1] && f4_den2 != {DET_DIV_W{1'b0}};
    f5_den2_hi <= f4_den2[DET_DIV_W-1:HALF_W];
    f5_abs2_hi <= abs2[DET_DIV_W-1:HALF_W];
    f6_clamp   <= !f5_den_pos || cmp_hi[HALF_W];
  end

  assign frac_clamp = f6_clamp;

  // DIVIDER AND OFFSET TABLE
  wire [7:0] quotient;

  dbd_det_div u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (div_go),
      .dividend(f4_abs),
      .divisor (f4_den2),
      .done    (div_done),
      .quotient(quotient)
  );

  dbd_det_frac_rom u_frac (
      .quotient(quotient),
      .fraction(div_q)
  );

endmodule
