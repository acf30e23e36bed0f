// Pipelined vectoring CORDIC giving the phase and raw magnitude of a block sum.
module dbd_trk_cordic #(
    parameter TAG_W = 8
) (
    clk,
    rst_n,
    in_valid,
    in_x,
    in_y,
    in_tag,
    out_valid,
    out_phase,
    out_mag,
    out_tag
);

  `include "dbd_trk_defs.vh"

  localparam STAGES = TRK_CORDIC_ITER + 1;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [TRK_C_W-1:0] in_x;
  input wire [TRK_C_W-1:0] in_y;
  input wire [TAG_W-1:0] in_tag;
  output wire out_valid;
  output wire [TRK_PHASE_W-1:0] out_phase;
  output wire [TRK_MAG_W-1:0] out_mag;
  output wire [TAG_W-1:0] out_tag;

  reg valid_q[0:STAGES-1];
  reg signed [TRK_CORDIC_W-1:0] x_q[0:STAGES-1];
  reg signed [TRK_CORDIC_W-1:0] y_q[0:STAGES-1];
  reg [TRK_PHASE_W-1:0] z_q[0:STAGES-1];
  reg [TAG_W-1:0] tag_q[0:STAGES-1];

  // ARCTANGENT STEPS
  function [TRK_PHASE_W-1:0] atan_step;
    input integer i;
    begin
      case (i)
        0: atan_step = 16'd8192;
        1: atan_step = 16'd4836;
        2: atan_step = 16'd2555;
        3: atan_step = 16'd1297;
        4: atan_step = 16'd651;
        5: atan_step = 16'd326;
        6: atan_step = 16'd163;
        7: atan_step = 16'd81;
        8: atan_step = 16'd41;
        9: atan_step = 16'd20;
        10: atan_step = 16'd10;
        11: atan_step = 16'd5;
        12: atan_step = 16'd3;
        13: atan_step = 16'd1;
        14: atan_step = 16'd1;
        default: atan_step = 16'd0;
      endcase
    end
  endfunction

  // RIGHT HALF PLANE
  wire signed [TRK_CORDIC_W-1:0] wide_x = $signed(
      {{(TRK_CORDIC_W - TRK_C_W) {in_x[TRK_C_W-1]}}, in_x}
  );
  wire signed [TRK_CORDIC_W-1:0] wide_y = $signed(
      {{(TRK_CORDIC_W - TRK_C_W) {in_y[TRK_C_W-1]}}, in_y}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= in_valid;
    end
  end

  always @(posedge clk) begin
    tag_q[0] <= in_tag;
    if (wide_x < 0) begin
      x_q[0] <= -wide_x;
      y_q[0] <= -wide_y;
      z_q[0] <= 16'h8000;
    end else begin
      x_q[0] <= wide_x;
      y_q[0] <= wide_y;
      z_q[0] <= 16'h0000;
    end
  end

  // MICRO-ROTATIONS
  genvar s;
  generate
    for (s = 1; s < STAGES; s = s + 1) begin : g_iter
      wire signed [TRK_CORDIC_W-1:0] x_shift = x_q[s-1] >>> (s - 1);
      wire signed [TRK_CORDIC_W-1:0] y_shift = y_q[s-1] >>> (s - 1);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[s] <= 1'b0;
        end else begin
          valid_q[s] <= valid_q[s-1];
        end
      end

      always @(posedge clk) begin
        tag_q[s] <= tag_q[s-1];
        if (y_q[s-1] < 0) begin
          x_q[s] <= x_q[s-1] - y_shift;
          y_q[s] <= y_q[s-1] + x_shift;
          z_q[s] <= z_q[s-1] - atan_step(s - 1);
        end else begin
          x_q[s] <= x_q[s-1] + y_shift;
          y_q[s] <= y_q[s-1] - x_shift;
          z_q[s] <= z_q[s-1] + atan_step(s - 1);
        end
      end
    end
  endgenerate

  // RESULT
  wire [TRK_CORDIC_W-1:0] final_x = $unsigned(x_q[STAGES-1]);

  assign out_valid = valid_q[STAGES-1];
  assign out_phase = z_q[STAGES-1];
  assign out_mag   = final_x[TRK_MAG_W-1:0];
  assign out_tag   = tag_q[STAGES-1];

endmodule
