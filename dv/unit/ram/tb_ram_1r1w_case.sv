// One dbd_ram_1r1w configuration driven at random and checked against a reference array.
module tb_ram_1r1w_case #(
    parameter int DEPTH       = 256,
    parameter int WIDTH       = 32,
    parameter int AW          = 8,
    parameter int SRAM_MACROS = 0
) (
    input  logic clk,
    input  logic run,
    output int   reads,       // fresh reads compared
    output int   collisions,  // same-clock read and write of one address, compared
    output int   bypasses,    // reads of the word written one clock before, compared
    output int   errors
);

  localparam int HOT_SPAN = 8;

  logic             ram_re;
  logic [   AW-1:0] ram_raddr;
  logic [WIDTH-1:0] ram_rdata;
  logic             ram_we;
  logic [   AW-1:0] ram_waddr;
  logic [WIDTH-1:0] ram_wdata;

  logic [WIDTH-1:0] ref_mem      [DEPTH];
  bit               ref_known    [DEPTH];
  logic [WIDTH-1:0] expect_word;
  bit               expect_known;
  bit               last_we;
  logic [   AW-1:0] last_waddr;
  int               hot_base;
  int               cycle;

  dbd_ram_1r1w #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .AW         (AW),
      .SRAM_MACROS(SRAM_MACROS)
  ) u_dut (
      .clk      (clk),
      .ram_re   (ram_re),
      .ram_raddr(ram_raddr),
      .ram_rdata(ram_rdata),
      .ram_we   (ram_we),
      .ram_waddr(ram_waddr),
      .ram_wdata(ram_wdata)
  );

  `include "dbd_ram_pick.svh"

  initial begin
    reads = 0;
    collisions = 0;
    bypasses = 0;
    errors = 0;
    expect_known = 0;
    last_we = 0;
    last_waddr = '0;
    hot_base = 0;
    cycle = 0;
    ram_re = 0;
    ram_we = 0;
    ram_raddr = '0;
    ram_waddr = '0;
    ram_wdata = '0;
    for (int i = 0; i < DEPTH; i++) begin
      ref_known[i] = 0;
    end
  end

  // CHECK AND DRIVE
  // Everything happens on the falling edge: first the output is checked against the last
  // read (a held word included), then the next clock's operations are chosen.
  always @(negedge clk) begin
    if (expect_known && ram_rdata !== expect_word) begin
      errors++;
      if (errors <= 4) begin
        $display("FAIL ram_1r1w %0dx%0d macros=%0d: cycle %0d read %h, expected %h", DEPTH, WIDTH,
                 SRAM_MACROS, cycle, ram_rdata, expect_word);
      end
    end

    ram_re = 0;
    ram_we = 0;
    if (run) begin
      cycle++;
      if (cycle % 256 == 0) begin
        hot_base = int'($urandom_range(DEPTH - 1, 0));
      end

      ram_we = ($urandom_range(99, 0) < 60);
      ram_waddr = pick_addr();
      ram_wdata = pick_word();
      ram_re = ($urandom_range(99, 0) < 60);
      ram_raddr = pick_addr();
      if (ram_re && ram_we && $urandom_range(99, 0) < 15) begin
        ram_raddr = ram_waddr;
      end else if (ram_re && last_we && $urandom_range(99, 0) < 15) begin
        ram_raddr = last_waddr;
      end

      // the read sees the array before this clock's write
      if (ram_re) begin
        expect_word  = ref_mem[ram_raddr];
        expect_known = ref_known[ram_raddr];
        if (expect_known) begin
          reads++;
          if (ram_we && ram_waddr == ram_raddr) begin
            collisions++;
          end
          if (last_we && last_waddr == ram_raddr) begin
            bypasses++;
          end
        end
      end
      if (ram_we) begin
        ref_mem[ram_waddr]   = ram_wdata;
        ref_known[ram_waddr] = 1;
      end
      last_we    = ram_we;
      last_waddr = ram_waddr;
    end
  end

endmodule
