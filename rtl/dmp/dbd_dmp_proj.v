// Projections of one symbol on the 12 angles of a half turn.
module dbd_dmp_proj (
    clk,
    in_i,
    in_q,
    out_proj
);

  `include "dbd_defs.vh"
  `include "dbd_dmp_defs.vh"

  localparam PROD_W = DBD_SAMP_W + DMP_TRIG_W;

  input wire clk;
  input wire [DBD_SAMP_W-1:0] in_i;
  input wire [DBD_SAMP_W-1:0] in_q;
  output wire [DMP_NANGLE*DMP_PROJ_W-1:0] out_proj;

  integer k;

  // ANGLE CONSTANTS
  function signed [DMP_TRIG_W-1:0] cos_k;
    input integer index;
    begin
      case (index)
        0: cos_k = 16'sd16384;
        1: cos_k = 16'sd15826;
        2: cos_k = 16'sd14189;
        3: cos_k = 16'sd11585;
        4: cos_k = 16'sd8192;
        5: cos_k = 16'sd4240;
        6: cos_k = 16'sd0;
        7: cos_k = -16'sd4240;
        8: cos_k = -16'sd8192;
        9: cos_k = -16'sd11585;
        10: cos_k = -16'sd14189;
        default: cos_k = -16'sd15826;
      endcase
    end
  endfunction

  function signed [DMP_TRIG_W-1:0] sin_k;
    input integer index;
    begin
      sin_k = cos_k((index + 18) % 24 < 12 ? (index + 18) % 24 : (index + 18) % 24 - 12);
      if ((index + 18) % 24 >= 12) begin
        sin_k = -sin_k;
      end
    end
  endfunction

  // PROJECTIONS
  wire signed [PROD_W-1:0] prod_i[0:DMP_NANGLE-1];
  wire signed [PROD_W-1:0] prod_q[0:DMP_NANGLE-1];
  reg signed [DMP_PROJ_W-1:0] proj[0:DMP_NANGLE-1];
  reg signed [DMP_PROJ_W-1:0] proj_next[0:DMP_NANGLE-1];
  reg signed [PROD_W:0] proj_sum;

  genvar g;
  generate
    for (g = 0; g < DMP_NANGLE; g = g + 1) begin : g_proj
      localparam signed [DMP_TRIG_W-1:0] COS = cos_k(g);
      localparam signed [DMP_TRIG_W-1:0] SIN = sin_k(g);

      dbd_mult #(
          .A_W(DBD_SAMP_W),
          .B_W(DMP_TRIG_W)
      ) u_cos (
          .clk(clk),
          .a($signed(in_i)),
          .b(COS),
          .product(prod_i[g])
      );

      dbd_mult #(
          .A_W(DBD_SAMP_W),
          .B_W(DMP_TRIG_W)
      ) u_sin (
          .clk(clk),
          .a($signed(in_q)),
          .b(SIN),
          .product(prod_q[g])
      );
    end
  endgenerate

  always @(*) begin
    for (k = 0; k < DMP_NANGLE; k = k + 1) begin
      proj_sum = prod_i[k] + prod_q[k] + 33'sd8192;
      proj_next[k] = $signed(proj_sum[DMP_PROJ_W+13:14]);
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < DMP_NANGLE; k = k + 1) begin
      proj[k] <= proj_next[k];
    end
  end

  generate
    for (g = 0; g < DMP_NANGLE; g = g + 1) begin : g_out
      assign out_proj[g*DMP_PROJ_W+:DMP_PROJ_W] = $unsigned(proj[g]);
    end
  endgenerate

endmodule
