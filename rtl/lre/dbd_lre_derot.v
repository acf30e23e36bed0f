// Per-carrier phase accumulator and symbol derotator, one symbol per clock.
module dbd_lre_derot (
    clk,
    rst_n,
    in_valid,
    in_car,
    in_kind,
    in_last,
    in_i,
    in_q,
    in_tag,
    in_load,
    in_phase,
    in_step,
    lre_sym_valid,
    lre_sym_car,
    lre_sym_kind,
    lre_sym_last,
    lre_sym_i,
    lre_sym_q,
    lre_sym_tag
);

  `include "dbd_defs.vh"
  `include "dbd_lre_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [DBD_CAR_W-1:0] in_car;
  input wire [DBD_KIND_W-1:0] in_kind;
  input wire in_last;
  input signed [DBD_SAMP_W-1:0] in_i;
  input signed [DBD_SAMP_W-1:0] in_q;
  input wire [1:0] in_tag;
  input wire in_load;
  input wire [DBD_PHASE_W-1:0] in_phase;
  input wire [LRE_ACC_W-1:0] in_step;
  output reg lre_sym_valid;
  output reg [DBD_CAR_W-1:0] lre_sym_car;
  output reg [DBD_KIND_W-1:0] lre_sym_kind;
  output reg lre_sym_last;
  output reg [DBD_SAMP_W-1:0] lre_sym_i;
  output reg [DBD_SAMP_W-1:0] lre_sym_q;
  output reg [1:0] lre_sym_tag;

  localparam SUM_W = DBD_SAMP_W + LRE_TRIG_W + 1;
  localparam ROUND_SHIFT = LRE_TRIG_W - 1;
  localparam signed [SUM_W-1:0] SAT_MAX = 32767;
  localparam signed [SUM_W-1:0] SAT_MIN = -32768;
  localparam signed [SUM_W-1:0] ROUND_HALF = 1 << (ROUND_SHIFT - 1);
  localparam ACC_HIGH_W = LRE_ACC_W - LRE_ACC_LOW_W;
  localparam LOAD_LOW_W = LRE_ACC_LOW_W - (LRE_ACC_W - DBD_PHASE_W);

  // CARRIER CONTEXT
  // Each carrier's phase is kept as a low half, a high half and the low half's last carry,
  // which the high half takes in its next update. The table index adds that carry back, so
  // the rotation is exact and no add spans all 24 bits.
  reg [LRE_ACC_LOW_W-1:0] phase_low[0:DBD_NCAR-1];
  reg [ACC_HIGH_W-1:0] phase_high[0:DBD_NCAR-1];
  reg [DBD_NCAR-1:0] phase_carry;
  reg [LRE_ACC_W-1:0] phase_step[0:DBD_NCAR-1];
  integer car;

  wire rotate = in_valid && (in_kind != DBD_KIND_END);
  wire [LRE_ACC_LOW_W-1:0] low_now = in_load
      ? {in_phase[LOAD_LOW_W-1:0], {(LRE_ACC_W - DBD_PHASE_W) {1'b0}}} : phase_low[in_car];
  wire [ACC_HIGH_W-1:0] high_now = in_load
      ? in_phase[DBD_PHASE_W-1:LOAD_LOW_W] : phase_high[in_car];
  wire carry_now = !in_load && phase_carry[in_car];
  wire [LRE_ACC_W-1:0] step_now = in_load ? in_step : phase_step[in_car];
  wire [LRE_ACC_LOW_W:0] low_next = {1'b0, low_now} + {1'b0, step_now[LRE_ACC_LOW_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (car = 0; car < DBD_NCAR; car = car + 1) begin
        phase_low[car]  <= {LRE_ACC_LOW_W{1'b0}};
        phase_high[car] <= {ACC_HIGH_W{1'b0}};
        phase_step[car] <= {LRE_ACC_W{1'b0}};
      end
      phase_carry <= {DBD_NCAR{1'b0}};
    end else if (rotate) begin
      phase_low[in_car] <= low_next[LRE_ACC_LOW_W-1:0];
      phase_carry[in_car] <= low_next[LRE_ACC_LOW_W];
      phase_high[in_car]  <= high_now + step_now[LRE_ACC_W-1:LRE_ACC_LOW_W]
          + {{(ACC_HIGH_W - 1) {1'b0}}, carry_now};
      phase_step[in_car] <= step_now;
    end
  end

  // PIPELINE FLAGS
  reg d1_valid, d2_valid, d3_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid      <= 1'b0;
      d2_valid      <= 1'b0;
      d3_valid      <= 1'b0;
      lre_sym_valid <= 1'b0;
    end else begin
      d1_valid      <= in_valid;
      d2_valid      <= d1_valid;
      d3_valid      <= d2_valid;
      lre_sym_valid <= d3_valid;
    end
  end

  // TABLE LOOKUP
  // The table is addressed straight from the phase, without an index register, so the
  // two-stage products add no clock to the derotator.
  reg [DBD_CAR_W-1:0] d1_car, d2_car, d3_car;
  reg [DBD_KIND_W-1:0] d1_kind, d2_kind, d3_kind;
  reg d1_last, d2_last, d3_last;
  reg [1:0] d1_tag, d2_tag, d3_tag;
  reg signed [DBD_SAMP_W-1:0] d1_i, d2_i, d3_i;
  reg signed [DBD_SAMP_W-1:0] d1_q, d2_q, d3_q;
  wire [LRE_TAB_W-1:0] table_index = high_now + {{(LRE_TAB_W - 1) {1'b0}}, carry_now}
      + {{(LRE_TAB_W - 1) {1'b0}}, low_now[LRE_ACC_LOW_W-1]};
  wire signed [LRE_TRIG_W-1:0] cosine;
  wire signed [LRE_TRIG_W-1:0] sine;

  always @(posedge clk) begin
    d1_car  <= in_car;
    d1_kind <= in_kind;
    d1_last <= in_last;
    d1_tag  <= in_tag;
    d1_i    <= in_i;
    d1_q    <= in_q;
    d2_car  <= d1_car;
    d2_kind <= d1_kind;
    d2_last <= d1_last;
    d2_tag  <= d1_tag;
    d2_i    <= d1_i;
    d2_q    <= d1_q;
    d3_car  <= d2_car;
    d3_kind <= d2_kind;
    d3_last <= d2_last;
    d3_tag  <= d2_tag;
    d3_i    <= d2_i;
    d3_q    <= d2_q;
  end

  dbd_lre_sincos u_sincos (
      .clk   (clk),
      .phase (table_index),
      .cosine(cosine),
      .sine  (sine)
  );

  // ROTATION
  wire signed [SUM_W-1:0] prod_i;
  wire signed [SUM_W-1:0] prod_q;

  dbd_lre_conj_mult #(
      .A_W  (DBD_SAMP_W),
      .B_W  (LRE_TRIG_W),
      .SUM_W(SUM_W)
  ) u_mult (
      .clk    (clk),
      .a_re   (d1_i),
      .a_im   (d1_q),
      .b_re   (cosine),
      .b_im   (sine),
      .prod_re(prod_i),
      .prod_im(prod_q)
  );

  wire signed [SUM_W-1:0] sum_i = prod_i + ROUND_HALF;
  wire signed [SUM_W-1:0] sum_q = prod_q + ROUND_HALF;
  wire signed [SUM_W-1:0] scaled_i = sum_i >>> ROUND_SHIFT;
  wire signed [SUM_W-1:0] scaled_q = sum_q >>> ROUND_SHIFT;

  function automatic signed [DBD_SAMP_W-1:0] saturate;
    input signed [SUM_W-1:0] value;
    begin
      if (value > SAT_MAX) begin
        saturate = $signed(SAT_MAX[DBD_SAMP_W-1:0]);
      end else if (value < SAT_MIN) begin
        saturate = $signed(SAT_MIN[DBD_SAMP_W-1:0]);
      end else begin
        saturate = $signed(value[DBD_SAMP_W-1:0]);
      end
    end
  endfunction

  // OUTPUT
  always @(posedge clk) begin
    lre_sym_car  <= d3_car;
    lre_sym_kind <= d3_kind;
    lre_sym_last <= d3_last;
    lre_sym_tag  <= d3_tag;
    if (d3_kind == DBD_KIND_END) begin
      lre_sym_i <= $unsigned(d3_i);
      lre_sym_q <= $unsigned(d3_q);
    end else begin
      lre_sym_i <= $unsigned(saturate(scaled_i));
      lre_sym_q <= $unsigned(saturate(scaled_q));
    end
  end

endmodule
