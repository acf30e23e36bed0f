// NCO and complex mixer of one down-converter carrier slot.
module dbd_ddc_mixer (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        car_en,
    input  wire [31:0] car_nco,
    input  wire        in_valid,
    input  wire [15:0] in_i,
    input  wire [15:0] in_q,
    input  wire        in_mark,
    input  wire [ 1:0] in_sfn,
    output wire        mix_valid,
    output wire [19:0] mix_i,
    output wire [19:0] mix_q,
    output wire        mix_mark,
    output wire [ 1:0] mix_sfn
);

  `include "dbd_defs.vh"
  `include "dbd_ddc_defs.vh"

  localparam QUAD_LSB = DDC_LUT_W - 2;
  localparam ROM_LAST = (1 << DDC_ROM_AW) - 1;

  // NCO PHASE, TWO HALVES
  // The accumulator adds the low half in the clock of the sample and the high half, with the
  // carry, one clock later, so the table index is taken in stage A from the high half.
  localparam HALF_W = DDC_PHASE_W / 2;

  reg  [HALF_W-1:0] phase_low;
  reg               phase_carry;  // carry of the last low step, owed to the high half
  reg               phase_step;  // a low step was taken in the last clock
  reg  [HALF_W-1:0] phase_high;  // one step behind the low half
  wire              accept = in_valid && car_en;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_low   <= {HALF_W{1'b0}};
      phase_carry <= 1'b0;
      phase_step  <= 1'b0;
      phase_high  <= {HALF_W{1'b0}};
    end else if (!car_en) begin
      phase_low   <= {HALF_W{1'b0}};
      phase_carry <= 1'b0;
      phase_step  <= 1'b0;
      phase_high  <= {HALF_W{1'b0}};
    end else begin
      if (accept) begin
        {phase_carry, phase_low} <= {1'b0, phase_low} + {1'b0, car_nco[HALF_W-1:0]};
      end
      phase_step <= accept;
      if (phase_step) begin
        phase_high <= phase_high + car_nco[DDC_PHASE_W-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, phase_carry};
      end
    end
  end

  // STAGE P, SAMPLE WAITS FOR THE HIGH HALF
  reg                  p_valid;
  reg                  p_mark;
  reg [ DBD_SFN_W-1:0] p_sfn;
  reg [DBD_SAMP_W-1:0] p_i;
  reg [DBD_SAMP_W-1:0] p_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_valid <= 1'b0;
      p_mark  <= 1'b0;
      p_sfn   <= {DBD_SFN_W{1'b0}};
    end else begin
      p_valid <= accept;
      p_mark  <= accept && in_mark;
      p_sfn   <= in_sfn;
    end
  end

  // Every slot holds its own copy of the sample, which is the same in every slot. The keep
  // attribute on a block of their own stops synthesis from merging the copies into one
  // register that drives every slot's multipliers.
  (* keep *)
  always @(posedge clk) begin
    p_i <= in_i;
    p_q <= in_q;
  end

  // STAGE A, SAMPLE AND TABLE INDEX
  reg                  a_valid;
  reg                  a_mark;
  reg [ DBD_SFN_W-1:0] a_sfn;
  reg [DBD_SAMP_W-1:0] a_i;
  reg [DBD_SAMP_W-1:0] a_q;
  reg [ DDC_LUT_W-1:0] a_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      a_mark  <= 1'b0;
      a_sfn   <= {DBD_SFN_W{1'b0}};
    end else begin
      a_valid <= p_valid && car_en;
      a_mark  <= p_mark && car_en;
      a_sfn   <= p_sfn;
    end
  end

  // own copy per slot, as in stage P
  (* keep *)
  always @(posedge clk) begin
    a_i <= p_i;
    a_q <= p_q;
  end

  always @(posedge clk) begin
    a_index <= phase_high[HALF_W-1-:DDC_LUT_W];
  end

  // QUADRANT FOLD
  wire [           1:0] quadrant = a_index[DDC_LUT_W-1-:2];
  wire [DDC_ROM_AW-1:0] fine = a_index[QUAD_LSB-1:0];
  wire [DDC_ROM_AW-1:0] fine_mirror = ROM_LAST[DDC_ROM_AW-1:0] - fine;
  wire [DDC_TRIG_W-1:0] sine_fine;
  wire [DDC_TRIG_W-1:0] sine_mirror;

  dbd_ddc_sine_rom u_rom_fine (
      .index(fine),
      .value(sine_fine)
  );

  dbd_ddc_sine_rom u_rom_mirror (
      .index(fine_mirror),
      .value(sine_mirror)
  );

  // The table holds 101 to 32767, so both words are positive as signed values.
  wire signed [DDC_TRIG_W-1:0] fine_value = $signed(sine_fine);
  wire signed [DDC_TRIG_W-1:0] mirror_value = $signed(sine_mirror);
  reg signed  [DDC_TRIG_W-1:0] cos_next;
  reg signed  [DDC_TRIG_W-1:0] sin_next;

  always @(*) begin
    case (quadrant)
      2'd0: begin
        cos_next = mirror_value;
        sin_next = fine_value;
      end
      2'd1: begin
        cos_next = -fine_value;
        sin_next = mirror_value;
      end
      2'd2: begin
        cos_next = -mirror_value;
        sin_next = -fine_value;
      end
      default: begin
        cos_next = fine_value;
        sin_next = -mirror_value;
      end
    endcase
  end

  // STAGE B, OPERANDS
  reg                         b_valid;
  reg                         b_mark;
  reg        [ DBD_SFN_W-1:0] b_sfn;
  reg signed [DBD_SAMP_W-1:0] b_i;
  reg signed [DBD_SAMP_W-1:0] b_q;
  reg signed [DDC_TRIG_W-1:0] b_cos;
  reg signed [DDC_TRIG_W-1:0] b_sin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_mark  <= 1'b0;
      b_sfn   <= {DBD_SFN_W{1'b0}};
    end else begin
      b_valid <= a_valid && car_en;
      b_mark  <= a_mark && car_en;
      b_sfn   <= a_sfn;
    end
  end

  // own copy per slot, as in stage P
  (* keep *)
  always @(posedge clk) begin
    b_i <= $signed(a_i);
    b_q <= $signed(a_q);
  end

  always @(posedge clk) begin
    b_cos <= cos_next;
    b_sin <= sin_next;
  end

  // PRODUCTS, TWO STAGES
  wire signed [DDC_PROD_W-1:0] prod_ic;
  wire signed [DDC_PROD_W-1:0] prod_qs;
  wire signed [DDC_PROD_W-1:0] prod_qc;
  wire signed [DDC_PROD_W-1:0] prod_is;

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(DDC_TRIG_W)
  ) u_mult_ic (
      .clk    (clk),
      .a      (b_i),
      .b      (b_cos),
      .product(prod_ic)
  );

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(DDC_TRIG_W)
  ) u_mult_qs (
      .clk    (clk),
      .a      (b_q),
      .b      (b_sin),
      .product(prod_qs)
  );

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(DDC_TRIG_W)
  ) u_mult_qc (
      .clk    (clk),
      .a      (b_q),
      .b      (b_cos),
      .product(prod_qc)
  );

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(DDC_TRIG_W)
  ) u_mult_is (
      .clk    (clk),
      .a      (b_i),
      .b      (b_sin),
      .product(prod_is)
  );

  reg                 c_valid;
  reg                 c_mark;
  reg [DBD_SFN_W-1:0] c_sfn;
  reg                 d_valid;
  reg                 d_mark;
  reg [DBD_SFN_W-1:0] d_sfn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
      c_mark  <= 1'b0;
      c_sfn   <= {DBD_SFN_W{1'b0}};
      d_valid <= 1'b0;
      d_mark  <= 1'b0;
      d_sfn   <= {DBD_SFN_W{1'b0}};
    end else begin
      c_valid <= b_valid && car_en;
      c_mark  <= b_mark && car_en;
      c_sfn   <= b_sfn;
      d_valid <= c_valid && car_en;
      d_mark  <= c_mark && car_en;
      d_sfn   <= c_sfn;
    end
  end

  // SUM AND ROUND
  // The sums cannot leave 33 bits and the rounded result always fits 20 bits.
  wire signed [DDC_PROD_W:0] sum_i = prod_ic + prod_qs;
  wire signed [DDC_PROD_W:0] sum_q = prod_qc - prod_is;
  wire signed [DDC_PROD_W:0] round_i = sum_i + (1 <<< (DDC_MIX_SHIFT - 1));
  wire signed [DDC_PROD_W:0] round_q = sum_q + (1 <<< (DDC_MIX_SHIFT - 1));

  assign mix_valid = d_valid;
  assign mix_mark = d_mark;
  assign mix_sfn = d_sfn;
  assign mix_i = round_i[DDC_MIX_SHIFT+DDC_DATA_W-1:DDC_MIX_SHIFT];
  assign mix_q = round_q[DDC_MIX_SHIFT+DDC_DATA_W-1:DDC_MIX_SHIFT];

endmodule
