// Cosine and sine of a 10-bit phase from a quarter-wave table, registered.
module dbd_lre_sincos (
    input  wire              clk,
    input  wire       [ 9:0] phase,
    output reg signed [15:0] cosine,
    output reg signed [15:0] sine
);

  wire [29:0] quarter;
  wire signed [15:0] base_cos;
  wire signed [15:0] base_sin;

  dbd_lre_sincos_rom u_rom (
      .index  (phase[7:0]),
      .quarter(quarter)
  );

  assign base_cos = $signed({1'b0, quarter[29:15]});
  assign base_sin = $signed({1'b0, quarter[14:0]});

  // QUADRANT FOLD
  always @(posedge clk) begin
    case (phase[9:8])
      2'd0: begin
        cosine <= base_cos;
        sine   <= base_sin;
      end
      2'd1: begin
        cosine <= -base_sin;
        sine   <= base_cos;
      end
      2'd2: begin
        cosine <= -base_cos;
        sine   <= -base_sin;
      end
      default: begin
        cosine <= base_sin;
        sine   <= -base_cos;
      end
    endcase
  end

endmodule
