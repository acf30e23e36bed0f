// Forwarding queue for header, payload and end symbols, one RAM read clock.
module dbd_lre_queue (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    pop_valid,
    pop_data,
    level
);

  `include "dbd_lre_defs.vh"

  localparam DATA_W = 40;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [DATA_W-1:0] push_data;
  input wire pop;
  output reg pop_valid;
  output wire [DATA_W-1:0] pop_data;
  output reg [LRE_FWD_AW:0] level;

  reg [LRE_FWD_AW-1:0] write_ptr;
  reg [LRE_FWD_AW-1:0] read_ptr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {LRE_FWD_AW{1'b0}};
      read_ptr  <= {LRE_FWD_AW{1'b0}};
      level     <= {(LRE_FWD_AW + 1) {1'b0}};
      pop_valid <= 1'b0;
    end else begin
      pop_valid <= pop;
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      if (push && !pop) begin
        level <= level + 1'b1;
      end else if (pop && !push) begin
        level <= level - 1'b1;
      end
    end
  end

  dbd_ram_1r1w #(
      .DEPTH(LRE_FWD_DEPTH),
      .WIDTH(DATA_W),
      .AW   (LRE_FWD_AW)
  ) u_ram (
      .clk      (clk),
      .ram_re   (pop),
      .ram_raddr(read_ptr),
      .ram_rdata(pop_data),
      .ram_we   (push),
      .ram_waddr(write_ptr),
      .ram_wdata(push_data)
  );

endmodule
