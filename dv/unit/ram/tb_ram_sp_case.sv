// One dbd_ram_sp configuration driven at random and checked against a reference array.
module tb_ram_sp_case #(
    parameter int DEPTH       = 2048,
    parameter int WIDTH       = 64,
    parameter int AW          = 11,
    parameter int SRAM_MACROS = 0
) (
    input  logic clk,
    input  logic run,
    output int   reads,  // fresh reads compared
    output int   holds,  // clocks that checked a held word after a write
    output int   errors
);

  localparam int HOT_SPAN = 8;

  logic             ram_en;
  logic             ram_we;
  logic [   AW-1:0] ram_addr;
  logic [WIDTH-1:0] ram_wdata;
  logic [WIDTH-1:0] ram_rdata;

  logic [WIDTH-1:0] ref_mem      [DEPTH];
  bit               ref_known    [DEPTH];
  logic [WIDTH-1:0] expect_word;
  bit               expect_known;
  bit               last_write;
  int               hot_base;
  int               cycle;

  dbd_ram_sp #(
      .DEPTH      (DEPTH),
      .WIDTH      (WIDTH),
      .AW         (AW),
      .SRAM_MACROS(SRAM_MACROS)
  ) u_dut (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  `include "dbd_ram_pick.svh"

  initial begin
    reads = 0;
    holds = 0;
    errors = 0;
    expect_known = 0;
    last_write = 0;
    hot_base = 0;
    cycle = 0;
    ram_en = 0;
    ram_we = 0;
    ram_addr = '0;
    ram_wdata = '0;
    for (int i = 0; i < DEPTH; i++) begin
      ref_known[i] = 0;
    end
  end

  // CHECK AND DRIVE
  // The output is checked on every falling edge, so a word must hold through writes and
  // idle clocks until the next read.
  always @(negedge clk) begin
    if (expect_known) begin
      if (ram_rdata !== expect_word) begin
        errors++;
        if (errors <= 4) begin
          $display("FAIL ram_sp %0dx%0d macros=%0d: cycle %0d read %h, expected %h", DEPTH, WIDTH,
                   SRAM_MACROS, cycle, ram_rdata, expect_word);
        end
      end else if (last_write) begin
        holds++;
      end
    end

    ram_en = 0;
    ram_we = 0;
    last_write = 0;
    if (run) begin
      cycle++;
      if (cycle % 256 == 0) begin
        hot_base = int'($urandom_range(DEPTH - 1, 0));
      end

      ram_en = ($urandom_range(99, 0) < 80);
      ram_we = ($urandom_range(99, 0) < 50);
      ram_addr = pick_addr();
      ram_wdata = pick_word();

      if (ram_en && ram_we) begin
        ref_mem[ram_addr]   = ram_wdata;
        ref_known[ram_addr] = 1;
        last_write          = 1;
      end else if (ram_en) begin
        expect_word  = ref_mem[ram_addr];
        expect_known = ref_known[ram_addr];
        if (expect_known) begin
          reads++;
        end
      end
    end
  end

endmodule
