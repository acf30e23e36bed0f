module dbd_timer_bfm #(
    parameter int TW = 48
) (
    input  logic          clk,
    input  logic          sample_tick,  // a sample time is on the ADC ports
    input  logic          sample_mark,  // the superframe starts with it
    output logic [TW-1:0] timestamp,
    output logic          sf_strobe
);

  // The time base counts sample times, not clocks, so gap clocks that the ADC model inserts move no
  // timestamp. A sample time is stamped with the count of those before it, or counts on from a loaded value.
  logic [TW-1:0] count = '0;
  logic [TW-1:0] load_value;
  bit load_pending = 1'b0;
  longint unsigned strobes = 0;

  assign timestamp = count;
  assign sf_strobe = sample_tick && sample_mark;

  always @(posedge clk) begin
    if (load_pending) begin
      count <= load_value;
      load_pending = 1'b0;
    end else if (sample_tick) begin
      count <= count + 1'b1;
    end
    if (sf_strobe) strobes <= strobes + 1;
  end

  // Gives the sample time after the next clock edge this stamp, for a jump in the time base.
  task automatic load(input logic [TW-1:0] value);
    load_value   = value;
    load_pending = 1'b1;
    wait (!load_pending);
  endtask

endmodule
