// CLOCK, RESET, WATCHDOG
// The including bench sets WATCHDOG, its limit in clocks.
logic clk = 1'b0;
logic rst_n = 1'b0;
int   cycle = 0;
int   errors = 0;

always #5 clk = ~clk;
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > WATCHDOG) begin
    $display("FAIL watchdog expired at cycle %0d", cycle);
    $finish;
  end
end

task automatic fail(input string msg);
  errors++;
  $display("FAIL [%0d] %s", cycle, msg);
endtask

task automatic tick(input int n = 1);
  repeat (n) @(posedge clk);
  #1;
endtask
