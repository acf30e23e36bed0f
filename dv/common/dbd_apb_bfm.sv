module dbd_apb_bfm #(
    parameter int AW         = 20,
    parameter int DW         = 32,
    parameter int WAIT_LIMIT = 64,  // wait states allowed in one access
    parameter int READY_HOLD = 2    // clocks after reset rises in which PREADY stays low
) (
    input  logic            clk,
    input  logic            rst_n,
    output logic            psel,
    output logic            penable,
    output logic            pwrite,
    output logic [  AW-1:0] paddr,
    output logic [  DW-1:0] pwdata,
    output logic [DW/8-1:0] pstrb,
    output logic [     2:0] pprot,
    input  logic [  DW-1:0] prdata,
    input  logic            pready,
    input  logic            pslverr
);

  // KNOBS
  int unsigned lead_clocks = 1;  // clock edges before the setup phase, 0 to start in this clock
  int unsigned give_up = 200;  // access phase clocks before the task stops waiting
  int log_fd = 0;  // when open, every access is written with its clock

  // STATE
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned accesses = 0;
  longint unsigned clock_count = 0;
  bit busy = 1'b0;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  always @(posedge clk) clock_count <= clock_count + 1;

  function automatic void fail(string text);
    $display("FAIL apb_bfm: %s (clock %0d)", text, clock_count);
    errors++;
  endfunction

  // ACCESS
  // Callers in parallel threads are served one at a time, in the order in which they find the bus free.
  task automatic transfer(input bit write, input logic [AW-1:0] addr, input logic [DW-1:0] data,
                          input logic [DW/8-1:0] strobe, output logic [DW-1:0] rdata, output logic error);
    int unsigned wait_clocks;
    while (busy) @(posedge clk);
    busy = 1'b1;
    repeat (lead_clocks) @(posedge clk);

    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? data : '0;
    pstrb   <= write ? strobe : '0;
    pprot   <= '0;
    @(posedge clk);
    penable <= 1'b1;

    wait_clocks = 0;
    do begin
      @(posedge clk);
      wait_clocks++;
      if (wait_clocks > give_up) begin
        fail($sformatf("access to %h still waiting after %0d clocks", addr, give_up));
        break;
      end
    end while (pready !== 1'b1);
    rdata = prdata;
    error = pslverr;
    if (log_fd != 0) $fdisplay(log_fd, "%0d APB %0d %h %h %0d", clock_count, write, addr, write ? data : rdata, error);
    psel    <= 1'b0;
    penable <= 1'b0;
    accesses++;
    busy = 1'b0;
  endtask

  task automatic write(input logic [AW-1:0] addr, input logic [DW-1:0] data, input bit expect_error,
                       output logic error);
    logic [DW-1:0] unused;
    transfer(1'b1, addr, data, '1, unused, error);
    checks++;
    if (error !== expect_error) fail($sformatf("write %h: PSLVERR %b, expected %b", addr, error, expect_error));
  endtask

  task automatic read(input logic [AW-1:0] addr, output logic [DW-1:0] data, input bit expect_error = 1'b0);
    logic error;
    transfer(1'b0, addr, '0, '0, data, error);
    checks++;
    if (error !== expect_error) fail($sformatf("read %h: PSLVERR %b, expected %b", addr, error, expect_error));
  endtask

  // PROTOCOL CHECKS
  // Wait states are counted from the first clock in which the completer may answer, because PREADY
  // stays low for READY_HOLD clocks after reset rises.
  int unsigned since_reset;
  int unsigned wait_states;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
      wait_states <= 0;
    end else begin
      if (since_reset < READY_HOLD) since_reset <= since_reset + 1;
      if (!(psel && penable) || pready) wait_states <= 0;
      else if (since_reset >= READY_HOLD) wait_states <= wait_states + 1;
    end
  end

  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);
  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && !penable |=> $stable(paddr) && $stable(pwrite) && $stable(pwdata) && $stable(pstrb) && $stable(pprot));
  a_access_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && !pready |=> psel && penable && $stable(paddr) && $stable(pwrite) && $stable(pwdata) &&
      $stable(pstrb) && $stable(pprot));
  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable);
  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |-> wait_states < WAIT_LIMIT);
  a_response_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown({pready, pslverr}));
  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready && !pwrite && !pslverr |-> !$isunknown(prdata));
  a_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !psel);

endmodule
