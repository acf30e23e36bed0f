// AXI4 write-only memory model with back-pressure, response reordering and error injection.
module dbd_axi_mem #(
    parameter int IDW = 3,
    parameter int AW  = 32,
    parameter int DW  = 64
) (
    input  logic           clk,
    input  logic           rst_n,
    input  logic [IDW-1:0] awid,
    input  logic [ AW-1:0] awaddr,
    input  logic [    7:0] awlen,
    input  logic [    2:0] awsize,
    input  logic [    1:0] awburst,
    input  logic           awvalid,
    output logic           awready,
    input  logic [ DW-1:0] wdata,
    input  logic [DW/8-1:0] wstrb,
    input  logic           wlast,
    input  logic           wvalid,
    output logic           wready,
    output logic [IDW-1:0] bid,
    output logic [    1:0] bresp,
    output logic           bvalid,
    input  logic           bready
);

  localparam int NID = 1 << IDW;

  // KNOBS
  int unsigned ready_pct = 70;          // chance that AWREADY or WREADY is high
  int unsigned resp_delay_max = 24;     // clocks from WLAST to the response
  int unsigned stall_until[NID];        // responses of an ID held until this clock
  int unsigned error_next[NID];         // responses of an ID still to fail
  int unsigned ring_base[NID];
  int unsigned ring_bytes[NID];
  bit          ring_known[NID];

  // STATE
  logic [DW-1:0] mem[longint unsigned];
  typedef struct {
    int unsigned   clock;
    logic [DW-1:0] data;
  } write_t;
  write_t history[longint unsigned][$];  // every value written, oldest first
  int unsigned   clock_count;
  int unsigned   errors;
  int unsigned   bursts;

  typedef struct {
    logic [IDW-1:0] id;
    longint unsigned addr;
    int unsigned     beats;
  } burst_t;
  burst_t aw_queue[$];
  int unsigned beat_index;

  typedef struct {
    int unsigned due;
    logic [1:0]  resp;
  } resp_t;
  resp_t resp_queue[NID][$];

  initial begin
    for (int i = 0; i < NID; i++) begin
      stall_until[i] = 0;
      error_next[i]  = 0;
      ring_known[i]  = 0;
    end
    errors = 0;
    bursts = 0;
  end

  function automatic void fail(string text);
    $display("FAIL axi_mem: %s (clock %0d)", text, clock_count);
    errors++;
  endfunction

  // READY GENERATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      clock_count <= 0;
    end else begin
      awready <= ($urandom_range(99) < ready_pct);
      wready  <= ($urandom_range(99) < ready_pct);
      clock_count <= clock_count + 1;
    end
  end

  // ADDRESS AND DATA CHANNELS
  // AXI4 lets write data arrive before its address, so beats wait in w_queue until an address
  // takes them, in order.
  typedef struct {
    logic [DW-1:0]   data;
    logic [DW/8-1:0] strb;
    logic            last;
  } beat_t;
  beat_t w_queue[$];

  // A plain always, because the burst count, the queues and the memory are also set by the
  // initial block and by clear(), which always_ff does not allow (Verilator MULTIDRIVEN).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= 0;
    end else begin
      int unsigned index;
      index = beat_index;

      if (awvalid && awready) begin
        burst_t burst;
        longint unsigned last_byte;
        burst.id    = awid;
        burst.addr  = awaddr;
        burst.beats = awlen + 1;
        last_byte   = awaddr + (awlen + 1) * (DW / 8) - 1;
        bursts++;
        if (awlen > 15) fail($sformatf("AWLEN %0d over 15", awlen));
        if (awsize != 3) fail($sformatf("AWSIZE %0d", awsize));
        if (awburst != 2'b01) fail("AWBURST not INCR");
        if (awaddr[2:0] != 0) fail($sformatf("unaligned AWADDR %h", awaddr));
        if ((awaddr >> 12) != (last_byte >> 12)) fail($sformatf("burst at %h crosses 4 KB", awaddr));
        if (ring_known[awid]) begin
          if (awaddr < ring_base[awid] || last_byte >= longint'(ring_base[awid]) + ring_bytes[awid]) begin
            fail($sformatf("VNO %0d write %h outside its ring", awid, awaddr));
          end
        end else begin
          fail($sformatf("write from VNO %0d without a ring", awid));
        end
        aw_queue.push_back(burst);
      end

      if (wvalid && wready) begin
        beat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        w_queue.push_back(beat);
        if (w_queue.size() > 64) fail("more than 64 write beats ahead of their addresses");
      end

      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        burst_t burst;
        beat_t  beat;
        burst = aw_queue[0];
        beat  = w_queue.pop_front();
        if (beat.strb != '1) fail("partial write strobe");
        mem[burst.addr+index*(DW/8)] = beat.data;
        begin
          write_t entry;
          entry.clock = clock_count;
          entry.data  = beat.data;
          history[burst.addr+index*(DW/8)].push_back(entry);
        end
        if (beat.last != (index == burst.beats - 1)) begin
          fail($sformatf("WLAST %0d on beat %0d of %0d", beat.last, index, burst.beats));
        end
        if (index == burst.beats - 1) begin
          resp_t response;
          response.due  = clock_count + 1 + $urandom_range(resp_delay_max);
          response.resp = 2'b00;
          if (error_next[burst.id] > 0) begin
            response.resp = 2'b10;
            error_next[burst.id]--;
          end
          resp_queue[burst.id].push_back(response);
          void'(aw_queue.pop_front());
          index = 0;
        end else begin
          index++;
        end
      end
      beat_index <= index;
    end
  end

  // RESPONSE CHANNEL
  // Heads of different IDs leave in random order, one ID keeps its own order. The queue pop is a
  // blocking update, so the search below already sees the next head of the ID just answered.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
      bid    <= '0;
      bresp  <= 2'b00;
    end else begin
      bit free;
      free = !bvalid;
      if (bvalid && bready) begin
        void'(resp_queue[bid].pop_front());
        free = 1;
      end
      if (free) begin
        int unsigned start;
        bit found;
        found = 0;
        bvalid <= 1'b0;
        start = $urandom_range(NID - 1);
        for (int k = 0; k < NID && !found; k++) begin
          int unsigned id;
          id = (start + k) % NID;
          if (resp_queue[id].size() > 0 && clock_count >= stall_until[id] &&
              clock_count >= resp_queue[id][0].due) begin
            found  = 1;
            bvalid <= 1'b1;
            bid    <= id[IDW-1:0];
            bresp  <= resp_queue[id][0].resp;
          end
        end
      end
    end
  end

  function automatic logic [DW-1:0] read_word(longint unsigned addr);
    if (mem.exists(addr)) return mem[addr];
    return 'x;
  endfunction

  function automatic bit written(longint unsigned addr);
    return mem.exists(addr);
  endfunction

  // A ring position keeps every value written to it, so a record can be read back after a later
  // record used the same position.
  function automatic int unsigned versions(longint unsigned addr);
    return history.exists(addr) ? history[addr].size() : 0;
  endfunction

  function automatic logic [DW-1:0] read_version(longint unsigned addr, int unsigned version);
    if (version >= versions(addr)) return 'x;
    return history[addr][version].data;
  endfunction

  function automatic int unsigned version_clock(longint unsigned addr, int unsigned version);
    return history[addr][version].clock;
  endfunction

  // The first value written to addr at or after a clock, -1 if none.
  function automatic int first_version_from(longint unsigned addr, int unsigned clock);
    for (int k = 0; k < versions(addr); k++) begin
      if (history[addr][k].clock >= clock) return k;
    end
    return -1;
  endfunction

  // Responses of an ID that wait for the channel, and whether each of them is due, stall apart.
  function automatic int unsigned pending(int unsigned id);
    return resp_queue[id].size();
  endfunction

  function automatic bit all_due(int unsigned id);
    foreach (resp_queue[id][k]) if (resp_queue[id][k].due > clock_count) return 0;
    return 1;
  endfunction

  function automatic void clear();
    mem.delete();
    history.delete();
    aw_queue.delete();
    w_queue.delete();
    for (int i = 0; i < NID; i++) begin
      resp_queue[i].delete();
      stall_until[i] = 0;
      error_next[i]  = 0;
    end
  endfunction

endmodule
