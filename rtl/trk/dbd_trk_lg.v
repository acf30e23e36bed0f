// Two-stage log2 by leading-one normalization and a 128-entry table, in 1/4096.
module dbd_trk_lg #(
    parameter IN_W = 32
) (
    clk,
    in_value,
    out_lg
);

  `include "dbd_trk_defs.vh"

  localparam EXP_W = 6;

  input wire clk;
  input wire [IN_W-1:0] in_value;
  output reg [TRK_LG_W-1:0] out_lg;

  // LEADING ONE
  reg [EXP_W-1:0] lead;
  integer b;

  always @(*) begin
    lead = {EXP_W{1'b0}};
    for (b = 1; b < IN_W; b = b + 1) begin
      if (in_value[b]) begin
        lead = b[EXP_W-1:0];
      end
    end
  end

  reg [ IN_W-1:0] value_q;
  reg [EXP_W-1:0] lead_q;

  always @(posedge clk) begin
    value_q <= in_value;
    lead_q  <= lead;
  end

  // MANTISSA AND TABLE
  wire [IN_W+6:0] wide = {value_q, 7'd0};
  wire [IN_W+6:0] aligned = wide >> lead_q;
  wire [6:0] fraction = aligned[6:0];
  wire [11:0] table_value;

  dbd_trk_lg_rom u_rom (
      .index(fraction),
      .value(table_value)
  );

  always @(posedge clk) begin
    out_lg <= {lead_q, 12'd0} + {{(TRK_LG_W - 12) {1'b0}}, table_value};
  end

endmodule
