// Eight-step restoring divider for the fractional peak position, two clocks a step.
module dbd_det_div (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [53:0] dividend,
    input  wire [53:0] divisor,
    output reg         done,
    output reg  [ 7:0] quotient
);

  `include "dbd_defs.vh"
  `include "dbd_det_defs.vh"

  localparam STEPS = 8;
  localparam HALF_W = DET_DIV_W / 2;

  // Each step takes two clocks: the low half of doubled - denominator first, then the high half
  // with its carry, whose carry out decides the quotient bit. A 54-bit carry in one clock would
  // not fit the period.
  reg [DET_DIV_W-1:0] remainder;
  reg [DET_DIV_W-1:0] denominator;
  reg [3:0] steps_left;
  reg half;
  reg [HALF_W-1:0] diff_lo;
  reg diff_cy;
  wire [DET_DIV_W-1:0] doubled = {remainder[DET_DIV_W-2:0], 1'b0};
  wire [HALF_W:0] sub_lo = {1'b0, doubled[HALF_W-1:0]} + {1'b0, ~denominator[HALF_W-1:0]} + 1'b1;
  wire [     HALF_W:0] sub_hi = {1'b0, doubled[DET_DIV_W-1:HALF_W]}
                              + {1'b0, ~denominator[DET_DIV_W-1:HALF_W]} + {{HALF_W{1'b0}}, diff_cy};
  wire fits = sub_hi[HALF_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder   <= {DET_DIV_W{1'b0}};
      denominator <= {DET_DIV_W{1'b0}};
      steps_left  <= 4'd0;
      half        <= 1'b0;
      diff_lo     <= {HALF_W{1'b0}};
      diff_cy     <= 1'b0;
      quotient    <= 8'd0;
      done        <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        remainder   <= dividend;
        denominator <= divisor;
        steps_left  <= STEPS[3:0];
        half        <= 1'b0;
        quotient    <= 8'd0;
      end else if (steps_left != 4'd0) begin
        half <= !half;
        if (!half) begin
          diff_lo <= sub_lo[HALF_W-1:0];
          diff_cy <= sub_lo[HALF_W];
        end else begin
          remainder  <= fits ? {sub_hi[HALF_W-1:0], diff_lo} : doubled;
          quotient   <= {quotient[6:0], fits};
          steps_left <= steps_left - 1'b1;
          done       <= (steps_left == 4'd1);
        end
      end
    end
  end

endmodule
