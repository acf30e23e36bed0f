// Iterative vectoring CORDIC returning the angle of a wide complex value.
module dbd_lre_cordic (
    clk,
    rst_n,
    start,
    in_x,
    in_y,
    done,
    angle
);

  `include "dbd_lre_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input signed [LRE_CORDIC_IN_W-1:0] in_x;
  input signed [LRE_CORDIC_IN_W-1:0] in_y;
  output reg done;
  output reg signed [LRE_ANGLE_W-1:0] angle;

  localparam ST_IDLE = 2'd0;
  localparam ST_NORM = 2'd1;
  localparam ST_ITER = 2'd2;
  localparam ST_FOLD = 2'd3;

  localparam SHIFT_W = 7;
  localparam [LRE_ANGLE_W-1:0] QUARTER_TURN = 1 << (LRE_ANGLE_W - 2);
  localparam [LRE_ITER_W-1:0] LAST_STEP = LRE_ITER - 1;
  localparam [SHIFT_W-1:0] NORM_LENGTH = LRE_CORDIC_NB;
  localparam ANGLE_HIGH_W = LRE_ANGLE_W - LRE_ANGLE_LOW_W;

  reg [1:0] state;
  reg [LRE_ITER_W-1:0] step;

  reg signed [LRE_CORDIC_IN_W-1:0] hold_x;
  reg signed [LRE_CORDIC_IN_W-1:0] hold_y;
  reg signed [SHIFT_W-1:0] shift;
  reg zero_input;

  reg signed [LRE_CORDIC_W-1:0] x;
  reg signed [LRE_CORDIC_W-1:0] y;
  reg finish;

  // BIT LENGTH OF THE LARGER MAGNITUDE
  wire [LRE_CORDIC_IN_W-1:0] mag_x = $unsigned(in_x[LRE_CORDIC_IN_W-1] ? -in_x : in_x);
  wire [LRE_CORDIC_IN_W-1:0] mag_y = $unsigned(in_y[LRE_CORDIC_IN_W-1] ? -in_y : in_y);
  wire [LRE_CORDIC_IN_W-1:0] mag_or = mag_x | mag_y;
  reg [SHIFT_W-1:0] bit_length;
  integer b;

  always @(*) begin
    bit_length = {SHIFT_W{1'b0}};
    for (b = 0; b < LRE_CORDIC_IN_W; b = b + 1) begin
      if (mag_or[b]) begin
        bit_length = b[SHIFT_W-1:0] + 1'b1;
      end
    end
  end

  // NORMALIZING SHIFT
  wire signed [LRE_CORDIC_IN_W+LRE_CORDIC_NB-1:0] wide_x = $signed(
      {{LRE_CORDIC_NB{hold_x[LRE_CORDIC_IN_W-1]}}, hold_x}
  );
  wire signed [LRE_CORDIC_IN_W+LRE_CORDIC_NB-1:0] wide_y = $signed(
      {{LRE_CORDIC_NB{hold_y[LRE_CORDIC_IN_W-1]}}, hold_y}
  );
  wire signed [LRE_CORDIC_IN_W+LRE_CORDIC_NB-1:0] norm_x = shift[SHIFT_W-1] ? (wide_x <<< (-shift)) : (wide_x >>> shift);
  wire signed [LRE_CORDIC_IN_W+LRE_CORDIC_NB-1:0] norm_y = shift[SHIFT_W-1] ? (wide_y <<< (-shift)) : (wide_y >>> shift);
  wire signed [LRE_CORDIC_W-1:0] start_x = $signed(norm_x[LRE_CORDIC_W-1:0]);
  wire signed [LRE_CORDIC_W-1:0] start_y = $signed(norm_y[LRE_CORDIC_W-1:0]);

  // MICRO-ROTATION
  wire [17:0] atan_step;
  wire signed [LRE_CORDIC_W-1:0] y_shifted = y >>> step;
  wire signed [LRE_CORDIC_W-1:0] x_shifted = x >>> step;
  wire rotate_down = !y[LRE_CORDIC_W-1];

  // ANGLE SUM
  // The angle is added in two halves, the high half one clock behind the low half with the
  // carry registered. It steers nothing, so the lag costs one clock at the end.
  reg [LRE_ANGLE_LOW_W-1:0] acc_low;
  reg [ANGLE_HIGH_W-1:0] acc_high;
  reg acc_carry;
  reg [ANGLE_HIGH_W-1:0] acc_top;  // high half of the last step

  // a step down adds ~T + 1
  wire [LRE_ANGLE_W-1:0] atan_term = rotate_down
      ? {{(LRE_ANGLE_W - 18) {1'b0}}, atan_step}
      : ~{{(LRE_ANGLE_W - 18) {1'b0}}, atan_step};
  wire [LRE_ANGLE_LOW_W:0] acc_low_next = {1'b0, acc_low} + {1'b0, atan_term[LRE_ANGLE_LOW_W-1:0]}
      + {{LRE_ANGLE_LOW_W{1'b0}}, !rotate_down};
  wire [ANGLE_HIGH_W-1:0] acc_high_next = acc_high + acc_top
      + {{(ANGLE_HIGH_W - 1) {1'b0}}, acc_carry};

  dbd_lre_atan_rom u_atan (
      .step (step),
      .angle(atan_step)
  );

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state  <= ST_IDLE;
      step   <= {LRE_ITER_W{1'b0}};
      finish <= 1'b0;
      done   <= 1'b0;
    end else begin
      done   <= finish;
      finish <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_NORM;
          end
        end
        ST_NORM: begin
          step  <= {LRE_ITER_W{1'b0}};
          state <= zero_input ? ST_IDLE : ST_FOLD;
          done  <= zero_input;
        end
        ST_FOLD: begin
          state <= ST_ITER;
        end
        ST_ITER: begin
          step <= step + 1'b1;
          if (step == LAST_STEP) begin
            state  <= ST_IDLE;
            finish <= 1'b1;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // DATAPATH
  always @(posedge clk) begin
    if (state == ST_IDLE && start) begin
      hold_x     <= in_x;
      hold_y     <= in_y;
      shift      <= $signed(bit_length - NORM_LENGTH);
      zero_input <= (bit_length == {SHIFT_W{1'b0}});
    end

    // The normalized pair is registered before the fold to split the shift from the negation.
    if (state == ST_NORM) begin
      if (zero_input) begin
        angle <= {LRE_ANGLE_W{1'b0}};
      end
      x <= start_x;
      y <= start_y;
    end

    if (state == ST_FOLD) begin
      acc_carry <= 1'b0;
      acc_top   <= {ANGLE_HIGH_W{1'b0}};
      if (x[LRE_CORDIC_W-1]) begin
        if (!y[LRE_CORDIC_W-1]) begin
          x                   <= y;
          y                   <= -x;
          {acc_high, acc_low} <= QUARTER_TURN;
        end else begin
          x                   <= -y;
          y                   <= x;
          {acc_high, acc_low} <= -QUARTER_TURN;
        end
      end else begin
        {acc_high, acc_low} <= {LRE_ANGLE_W{1'b0}};
      end
    end

    if (state == ST_ITER) begin
      if (rotate_down) begin
        x <= x + y_shifted;
        y <= y - x_shifted;
      end else begin
        x <= x - y_shifted;
        y <= y + x_shifted;
      end
      acc_low   <= acc_low_next[LRE_ANGLE_LOW_W-1:0];
      acc_carry <= acc_low_next[LRE_ANGLE_LOW_W];
      acc_top   <= atan_term[LRE_ANGLE_W-1:LRE_ANGLE_LOW_W];
      acc_high  <= acc_high_next;
    end

    if (finish) begin
      angle <= $signed({acc_high_next, acc_low});
    end
  end

endmodule
