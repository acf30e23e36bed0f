// Input FIFO of one matched filter carrier, with its two oldest samples always readable.
module dbd_mf_fifo (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        car_en,
    input  wire        in_valid,
    input  wire [34:0] in_data,
    input  wire [ 1:0] pop,
    output wire [34:0] head0,
    output wire [34:0] head1,
    output reg  [ 4:0] count,
    output reg         overflow
);

  `include "dbd_defs.vh"
  `include "dbd_mf_defs.vh"

  localparam DATA_W = 35;  // {sfn, sf, q, i}
  localparam SF_BIT = 2 * DBD_SAMP_W;
  localparam SFN_LSB = SF_BIT + 1;

  reg  [    DATA_W-1:0] mem                                                [0:MF_FIFO_DEPTH-1];
  reg  [MF_FIFO_AW-1:0] write_ptr;
  reg  [MF_FIFO_AW-1:0] read_ptr;

  wire                  full = (count == MF_FIFO_DEPTH[MF_FIFO_CNT_W-1:0]);
  wire                  write = in_valid && car_en && !full;
  wire                  drop = in_valid && car_en && full;
  wire [MF_FIFO_AW-1:0] read_next = read_ptr + 1'b1;

  assign head0 = mem[read_ptr];
  assign head1 = mem[read_next];

  // HELD MARK
  // A marked sample dropped on overflow leaves its mark here for the next sample written,
  // because the mark is timing state that det needs. A newer mark replaces an older one.
  reg                  held_mark;
  reg  [DBD_SFN_W-1:0] held_sfn;
  wire                 in_mark = in_data[SF_BIT];
  wire [DBD_SFN_W-1:0] in_sfn = in_data[SFN_LSB+:DBD_SFN_W];
  wire                 write_mark = in_mark || held_mark;
  wire [DBD_SFN_W-1:0] write_sfn = in_mark ? in_sfn : held_sfn;
  wire [   DATA_W-1:0] write_data = {write_sfn, write_mark, in_data[SF_BIT-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_mark <= 1'b0;
      held_sfn  <= {DBD_SFN_W{1'b0}};
    end else if (!car_en) begin
      held_mark <= 1'b0;
      held_sfn  <= {DBD_SFN_W{1'b0}};
    end else if (drop && in_mark) begin
      held_mark <= 1'b1;
      held_sfn  <= in_sfn;
    end else if (write) begin
      held_mark <= 1'b0;
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (write) begin
      mem[write_ptr] <= write_data;
    end
  end

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {MF_FIFO_AW{1'b0}};
      read_ptr  <= {MF_FIFO_AW{1'b0}};
      count     <= {MF_FIFO_CNT_W{1'b0}};
      overflow  <= 1'b0;
    end else if (!car_en) begin
      write_ptr <= {MF_FIFO_AW{1'b0}};
      read_ptr  <= {MF_FIFO_AW{1'b0}};
      count     <= {MF_FIFO_CNT_W{1'b0}};
      overflow  <= 1'b0;
    end else begin
      if (write) begin
        write_ptr <= write_ptr + 1'b1;
      end
      read_ptr <= read_ptr + {{(MF_FIFO_AW - 2) {1'b0}}, pop};
      count <= count + {{(MF_FIFO_CNT_W - 1) {1'b0}}, write} - {{(MF_FIFO_CNT_W - 2) {1'b0}}, pop};
      overflow <= drop;
    end
  end

endmodule
