// Segment path: interpolated phase, derotation and gain to unit amplitude.
module dbd_trk_rot (
    clk,
    rst_n,
    rot_valid,
    rot_car,
    rot_index,
    rot_first,
    rot_last,
    rot_i,
    rot_q,
    rot_anchor,
    rot_delta,
    rot_gain,
    rot_shift,
    rot_scale,
    rot_mc,
    trk_seg_valid,
    trk_seg_car,
    trk_seg_first,
    trk_seg_last,
    trk_seg_i,
    trk_seg_q,
    trk_seg_mc,
    trk_seg_scale
);

  `include "dbd_defs.vh"
  `include "dbd_trk_defs.vh"

  localparam DEPTH = 10;
  localparam PROD_W = 2 * DBD_SAMP_W;
  localparam GAIN_PROD_W = TRK_DEROT_W + TRK_GAIN_W + 1;

  input wire clk;
  input wire rst_n;
  input wire rot_valid;
  input wire [DBD_CAR_W-1:0] rot_car;
  input wire [5:0] rot_index;
  input wire rot_first;
  input wire rot_last;
  input wire [DBD_SAMP_W-1:0] rot_i;
  input wire [DBD_SAMP_W-1:0] rot_q;
  input wire [TRK_PHASE_W-1:0] rot_anchor;
  input wire [TRK_PHASE_W-1:0] rot_delta;
  input wire [TRK_GAIN_W-1:0] rot_gain;
  input wire [TRK_SHIFT_W-1:0] rot_shift;
  input wire [DBD_SCALE_W-1:0] rot_scale;
  input wire [DBD_MC_W-1:0] rot_mc;
  output reg trk_seg_valid;
  output reg [DBD_CAR_W-1:0] trk_seg_car;
  output reg trk_seg_first;
  output reg trk_seg_last;
  output reg [DBD_SAMP_W-1:0] trk_seg_i;
  output reg [DBD_SAMP_W-1:0] trk_seg_q;
  output reg [DBD_MC_W-1:0] trk_seg_mc;
  output reg [DBD_SCALE_W-1:0] trk_seg_scale;

  integer s;
  integer stage;
  integer tap;

  // CONTROL DELAY LINE
  reg valid_q[1:DEPTH];
  reg first_q[1:DEPTH];
  reg last_q[1:DEPTH];
  reg [DBD_CAR_W-1:0] car_q[1:DEPTH];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 1; s <= DEPTH; s = s + 1) begin
        valid_q[s] <= 1'b0;
      end
    end else begin
      valid_q[1] <= rot_valid;
      for (s = 2; s <= DEPTH; s = s + 1) begin
        valid_q[s] <= valid_q[s-1];
      end
    end
  end

  always @(posedge clk) begin
    first_q[1] <= rot_first;
    last_q[1]  <= rot_last;
    car_q[1]   <= rot_car;
    for (stage = 2; stage <= DEPTH; stage = stage + 1) begin
      first_q[stage] <= first_q[stage-1];
      last_q[stage]  <= last_q[stage-1];
      car_q[stage]   <= car_q[stage-1];
    end
  end

  // SYMBOL DELAY TO THE DEROTATOR
  // The symbol store registers its read word, so rot_i and rot_q come one clock after rot_valid
  // and enter the delay line at its second stage.
  reg signed [DBD_SAMP_W-1:0] sym_i[2:5];
  reg signed [DBD_SAMP_W-1:0] sym_q[2:5];

  always @(posedge clk) begin
    sym_i[2] <= $signed(rot_i);
    sym_q[2] <= $signed(rot_q);
    for (tap = 3; tap <= 5; tap = tap + 1) begin
      sym_i[tap] <= sym_i[tap-1];
      sym_q[tap] <= sym_q[tap-1];
    end
  end

  // INTERPOLATED PHASE
  // Segment constants are taken as the first symbol passes, because the reader moves on to the next segment while this one is still in the pipeline.
  reg [TRK_PHASE_W-1:0] seg_anchor;
  reg [TRK_PHASE_W-1:0] seg_delta;
  reg [15:0] weight_q;
  wire [15:0] weight;

  dbd_trk_weight_rom u_weight (
      .index(rot_index),
      .value(weight)
  );

  always @(posedge clk) begin
    weight_q <= weight;
    if (rot_valid && rot_first) begin
      seg_anchor <= rot_anchor;
      seg_delta  <= rot_delta;
    end
  end

  wire signed [TRK_PHASE_W+16:0] step_product;

  dbd_mult #(
      .A_W(TRK_PHASE_W),
      .B_W(17)
  ) u_step (
      .clk(clk),
      .a($signed(seg_delta)),
      .b($signed({1'b0, weight_q})),
      .product(step_product)
  );

  reg [TRK_PHASE_W-1:0] phase4;

  always @(posedge clk) begin
    phase4 <= seg_anchor + step_product[TRK_PHASE_W+15:16];
  end

  // SINE AND COSINE
  wire [TRK_PHASE_W-1:0] phase_rounded = phase4 + 16'd32;
  wire [1:0] quadrant = phase_rounded[15:14];
  wire [7:0] offset = phase_rounded[13:6];
  wire [8:0] mirror = 9'd256 - {1'b0, offset};
  wire [14:0] sine_direct;
  wire [14:0] sine_mirror;

  dbd_trk_qs_rom u_direct (
      .index({1'b0, offset}),
      .value(sine_direct)
  );

  dbd_trk_qs_rom u_mirror (
      .index(mirror),
      .value(sine_mirror)
  );

  wire signed [TRK_TRIG_W-1:0] direct = $signed({1'b0, sine_direct});
  wire signed [TRK_TRIG_W-1:0] mirrored = $signed({1'b0, sine_mirror});
  reg signed  [TRK_TRIG_W-1:0] cosine5;
  reg signed  [TRK_TRIG_W-1:0] sine5;

  always @(posedge clk) begin
    case (quadrant)
      2'd0: begin
        cosine5 <= mirrored;
        sine5   <= direct;
      end
      2'd1: begin
        cosine5 <= -direct;
        sine5   <= mirrored;
      end
      2'd2: begin
        cosine5 <= -mirrored;
        sine5   <= -direct;
      end
      default: begin
        cosine5 <= direct;
        sine5   <= -mirrored;
      end
    endcase
  end

  // DEROTATION
  wire signed [PROD_W-1:0] i_cos;
  wire signed [PROD_W-1:0] q_sin;
  wire signed [PROD_W-1:0] q_cos;
  wire signed [PROD_W-1:0] i_sin;

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(TRK_TRIG_W)
  ) u_i_cos (
      .clk(clk),
      .a(sym_i[5]),
      .b(cosine5),
      .product(i_cos)
  );

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(TRK_TRIG_W)
  ) u_q_sin (
      .clk(clk),
      .a(sym_q[5]),
      .b(sine5),
      .product(q_sin)
  );

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(TRK_TRIG_W)
  ) u_q_cos (
      .clk(clk),
      .a(sym_q[5]),
      .b(cosine5),
      .product(q_cos)
  );

  dbd_mult #(
      .A_W(DBD_SAMP_W),
      .B_W(TRK_TRIG_W)
  ) u_i_sin (
      .clk(clk),
      .a(sym_i[5]),
      .b(sine5),
      .product(i_sin)
  );

  wire signed [PROD_W:0] sum_i = i_cos + q_sin + 33'sd8192;
  wire signed [PROD_W:0] sum_q = q_cos - i_sin + 33'sd8192;
  reg signed [TRK_DEROT_W-1:0] derot_i;
  reg signed [TRK_DEROT_W-1:0] derot_q;

  always @(posedge clk) begin
    derot_i <= $signed(sum_i[TRK_DEROT_W+13:14]);
    derot_q <= $signed(sum_q[TRK_DEROT_W+13:14]);
  end

  // GAIN TO UNIT AMPLITUDE
  reg [ TRK_GAIN_W-1:0] seg_gain;
  reg [TRK_SHIFT_W-1:0] seg_shift;

  always @(posedge clk) begin
    if (valid_q[8] && first_q[8]) begin
      seg_gain  <= rot_gain;
      seg_shift <= rot_shift;
    end
  end

  wire [TRK_GAIN_W-1:0] gain_now = (valid_q[8] && first_q[8]) ? rot_gain : seg_gain;
  wire signed [GAIN_PROD_W-1:0] gained_i;
  wire signed [GAIN_PROD_W-1:0] gained_q;

  dbd_mult #(
      .A_W(TRK_DEROT_W),
      .B_W(TRK_GAIN_W + 1)
  ) u_gain_i (
      .clk(clk),
      .a(derot_i),
      .b($signed({1'b0, gain_now})),
      .product(gained_i)
  );

  dbd_mult #(
      .A_W(TRK_DEROT_W),
      .B_W(TRK_GAIN_W + 1)
  ) u_gain_q (
      .clk(clk),
      .a(derot_q),
      .b($signed({1'b0, gain_now})),
      .product(gained_q)
  );

  // Rounding as ((x >> (sh - 1)) + 1) >> 1 keeps the carry chain to the 17 bits that survive
  // saturation instead of the full product width.
  localparam signed [GAIN_PROD_W-1:0] TRUNC_HIGH = 65535;
  localparam signed [GAIN_PROD_W-1:0] TRUNC_LOW = -65537;

  wire [TRK_SHIFT_W-1:0] pre_shift = seg_shift - 1'b1;
  wire signed [GAIN_PROD_W-1:0] trunc_i = gained_i >>> pre_shift;
  wire signed [GAIN_PROD_W-1:0] trunc_q = gained_q >>> pre_shift;
  wire [DBD_SAMP_W:0] bumped_i = trunc_i[DBD_SAMP_W:0] + 1'b1;
  wire [DBD_SAMP_W:0] bumped_q = trunc_q[DBD_SAMP_W:0] + 1'b1;

  function [DBD_SAMP_W-1:0] saturate;
    input signed [GAIN_PROD_W-1:0] truncated;
    input [DBD_SAMP_W-1:0] rounded;
    begin
      if (truncated >= TRUNC_HIGH) begin
        saturate = 16'h7fff;
      end else if (truncated < TRUNC_LOW) begin
        saturate = 16'h8000;
      end else begin
        saturate = rounded;
      end
    end
  endfunction

  wire [DBD_SAMP_W-1:0] out_i = saturate(trunc_i, bumped_i[DBD_SAMP_W:1]);
  wire [DBD_SAMP_W-1:0] out_q = saturate(trunc_q, bumped_q[DBD_SAMP_W:1]);

  // OUTPUT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_seg_valid <= 1'b0;
      trk_seg_car <= {DBD_CAR_W{1'b0}};
      trk_seg_first <= 1'b0;
      trk_seg_last <= 1'b0;
      trk_seg_i <= {DBD_SAMP_W{1'b0}};
      trk_seg_q <= {DBD_SAMP_W{1'b0}};
      trk_seg_mc <= {DBD_MC_W{1'b0}};
      trk_seg_scale <= {DBD_SCALE_W{1'b0}};
    end else begin
      trk_seg_valid <= valid_q[DEPTH];
      trk_seg_car <= car_q[DEPTH];
      trk_seg_first <= valid_q[DEPTH] && first_q[DEPTH];
      trk_seg_last <= valid_q[DEPTH] && last_q[DEPTH];
      trk_seg_i <= out_i;
      trk_seg_q <= out_q;
      if (valid_q[DEPTH] && first_q[DEPTH]) begin
        trk_seg_mc <= rot_mc;
        trk_seg_scale <= rot_scale;
      end
    end
  end

endmodule
