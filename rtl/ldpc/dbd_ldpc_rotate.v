// Cyclic rotation of a row of NELEM elements, element r of the output is element (r + shift) mod NELEM.
module dbd_ldpc_rotate (
    rot_in,
    rot_shift,
    rot_out
);

  parameter ELEM_W = 8;
  parameter NELEM = 64;
  parameter SEL_COPIES = 1;  // copies of rot_shift, each for a slice of the output elements

  localparam ROW_W = NELEM * ELEM_W;
  localparam SHIFT_W = 6;

  input wire [ROW_W-1:0] rot_in;
  input wire [SEL_COPIES*SHIFT_W-1:0] rot_shift;
  output wire [ROW_W-1:0] rot_out;

  // STAGES
  wire [ROW_W-1:0] stage[0:SHIFT_W];

  assign stage[0] = rot_in;

  localparam SLICE = NELEM / SEL_COPIES;

  // A row narrower than 64 (reduced layout size) takes the shift modulo NELEM, so the upper
  // stages select the same element on both inputs and synthesis removes them.
  genvar b;
  genvar e;
  generate
    for (b = 0; b < SHIFT_W; b = b + 1) begin : g_stage
      for (e = 0; e < NELEM; e = e + 1) begin : g_elem
        localparam FROM = (e + (1 << b)) % NELEM;
        localparam COPY = e / SLICE;
        assign stage[b+1][e*ELEM_W+:ELEM_W] = rot_shift[COPY*SHIFT_W+b]
            ? stage[b][FROM*ELEM_W+:ELEM_W]
            : stage[b][e*ELEM_W+:ELEM_W];
      end
    end
  endgenerate

  assign rot_out = stage[SHIFT_W];

endmodule
