// Admission request queue, head entry held on the output flops.
module dbd_hdr_admq (
    clk,
    rst_n,
    push,
    push_entry,
    ready,
    head_valid,
    head_entry
);

  `include "dbd_hdr_defs.vh"

  localparam ENTRY_W = 176;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [ENTRY_W-1:0] push_entry;
  input wire ready;
  output wire head_valid;
  output wire [ENTRY_W-1:0] head_entry;

  reg [ENTRY_W-1:0] slot[0:HDR_QUEUE-1];
  reg [HDR_QUEUE_W:0] level;
  integer s;

  wire pop = head_valid && ready;
  wire [HDR_QUEUE_W:0] write_pos = pop ? level - 1'b1 : level;

  assign head_valid = (level != 0);
  assign head_entry = slot[0];

  // Entries move down one place on every pop, so the head is always slot 0.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level <= {(HDR_QUEUE_W + 1) {1'b0}};
      for (s = 0; s < HDR_QUEUE; s = s + 1) begin
        slot[s] <= {ENTRY_W{1'b0}};
      end
    end else begin
      for (s = 0; s < HDR_QUEUE; s = s + 1) begin
        if (push && write_pos == s[HDR_QUEUE_W:0]) begin
          slot[s] <= push_entry;
        end else if (pop && s < HDR_QUEUE - 1) begin
          slot[s] <= slot[s+1];
        end
      end
      if (push && !pop) begin
        level <= level + 1'b1;
      end else if (pop && !push) begin
        level <= level - 1'b1;
      end
    end
  end

endmodule
