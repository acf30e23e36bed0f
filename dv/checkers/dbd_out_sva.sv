module dbd_out_sva #(
    parameter int NV = 8
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [19:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr,
    input logic [31:0] prdata,
    input logic [2:0] m_axi_awid,
    input logic [31:0] m_axi_awaddr,
    input logic [7:0] m_axi_awlen,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [63:0] m_axi_wdata,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [2:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [NV*26-1:0] ring_base,
    input logic [NV*4-1:0] ring_log2,
    input logic [NV*8-1:0] ring_stride,
    input logic [NV*2-1:0] slot_valid,
    input logic start_valid,
    input logic [2:0] start_vno,
    input logic out_rel_valid,
    input logic [6:0] out_rel_desc,
    input logic sch_rec_valid,
    input logic [6:0] sch_rec_desc,
    input logic [2:0] sch_rec_vno,
    input logic out_rec_ready,
    input logic [NV-1:0] ring_halted
);

  // APB
  // held in reset from the second clock of reset on, so random initial state is excluded
  logic in_reset = 1'b0;
  always_ff @(posedge clk) in_reset <= !rst_n;

  a_pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);
  a_pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);
  a_pready_reset :
  assert property (@(posedge clk) in_reset && !rst_n |-> !pready);
  a_regs_second_clock :
  assert property (@(posedge clk) disable iff (!rst_n)
    $rose(psel && penable) && paddr[19:16] == 4'd0 |-> !pready ##1 pready);
  a_pready_one :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);

  // AXI HANDSHAKES
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr) &&
    $stable(m_axi_awlen) && $stable(m_axi_awid));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata) && $stable(m_axi_wlast));
  a_valid_reset :
  assert property (@(posedge clk) in_reset && !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready);

  // BURST SHAPE
  a_align :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awaddr[2:0] == 3'd0);
  a_no_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> {20'd0, m_axi_awaddr[11:0]} + ({24'd0, m_axi_awlen} + 32'd1) * 8 <= 32'd4096);

  // address inside the ring of its ID
  logic [31:0] lo;
  logic [33:0] hi;
  assign lo = {ring_base[m_axi_awid*26+:26], 6'd0};
  assign hi = {2'b00, lo} + ((34'd1 << ring_log2[m_axi_awid*4+:4]) * ring_stride[m_axi_awid*8+:8] * 64);
  a_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awaddr >= lo &&
    {2'b00, m_axi_awaddr} + ({26'd0, m_axi_awlen} + 34'd1) * 8 <= hi);

  // WLAST closes a data burst as long as its address says, pairing bursts in order
  typedef struct {
    int id;
    logic [31:0] addr;
    int beats;
  } aw_burst_t;
  typedef struct {
    int beats;
    int bytes;  // payload bytes of metadata word 3, if the burst has that beat
  } w_burst_t;
  aw_burst_t aw_bursts[$];
  w_burst_t w_bursts[$];
  int w_count;
  int w_bytes;
  logic len_bad;

  // Bursts of a record are cut at 16 beats, the record end and the next 4 KB boundary. A burst
  // opens a new record unless it continues the last burst of its ID while that record has beats
  // left. The record length comes from the payload bytes in its own metadata.
  int rec_left[NV];
  logic [31:0] rec_next[NV];
  logic shape_bad;

  function automatic int burst_expected(input int left, input logic [31:0] addr);
    int beats;
    int to_4k;
    beats = (left < 16) ? left : 16;
    to_4k = 512 - int'(addr[11:3]);
    return (beats < to_4k) ? beats : to_4k;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_bursts.delete();
      w_bursts.delete();
      w_count <= 0;
      w_bytes <= -1;
      len_bad <= 1'b0;
      shape_bad <= 1'b0;
      for (int v = 0; v < NV; v++) begin
        rec_left[v] <= 0;
        rec_next[v] <= '0;
      end
    end else begin
      if (m_axi_awvalid && m_axi_awready)
        aw_bursts.push_back('{int'(m_axi_awid), m_axi_awaddr, int'(m_axi_awlen) + 1});
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_bursts.push_back('{w_count + 1, (w_count == 3) ? int'(m_axi_wdata[47:32]) : w_bytes});
          w_count <= 0;
          w_bytes <= -1;
        end else begin
          w_count <= w_count + 1;
          if (w_count == 3) w_bytes <= int'(m_axi_wdata[47:32]);
        end
      end
      len_bad   <= 1'b0;
      shape_bad <= 1'b0;
      if (aw_bursts.size() != 0 && w_bursts.size() != 0) begin
        automatic aw_burst_t aw = aw_bursts.pop_front();
        automatic w_burst_t w = w_bursts.pop_front();
        automatic int left = rec_left[aw.id];
        len_bad <= (aw.beats != w.beats);
        if (left == 0 || aw.addr != rec_next[aw.id]) begin
          left = (w.bytes < 0) ? 0 : 8 + w.bytes / 8;
        end
        shape_bad <= (left == 0) || (aw.beats != burst_expected(left, aw.addr));
        rec_left[aw.id] <= (aw.beats < left) ? left - aw.beats : 0;
        rec_next[aw.id] <= aw.addr + 32'(aw.beats * 8);
      end
    end
  end
  a_wlast_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !len_bad);
  a_burst_max :
  assert property (@(posedge clk) disable iff (!rst_n) w_count < 16);
  a_burst_len :
  assert property (@(posedge clk) disable iff (!rst_n) !shape_bad);

  // RECORDS IN FLIGHT
  a_two_per_vno :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_valid |-> !slot_valid[start_vno*2+1]);

  // RECORD HANDSHAKE
  // out_rec_ready is a constant of the specification outside reset, so it is checked in every
  // clock, not only with a request. It is low in the first clock after reset.
  logic run_before;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_before <= 1'b0;
    else run_before <= 1'b1;
  end

  a_rec_ready :
  assert property (@(posedge clk) disable iff (!rst_n) run_before |-> out_rec_ready);

  // HALT AND RESTART
  // Records held per VNO, from the request and release ports. A release counts in its own
  // clock and a request from the clock after its transfer.
  logic [2:0] desc_vno[128];
  int held[NV];
  logic [NV-1:0] rel_now;
  logic [NV-1:0] empty;

  always_comb begin
    for (int v = 0; v < NV; v++) begin
      rel_now[v] = out_rel_valid && desc_vno[out_rel_desc] == 3'(v);
      empty[v] = held[v] - int'(rel_now[v]) == 0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < NV; v++) held[v] <= 0;
    end else begin
      for (int v = 0; v < NV; v++) begin
        held[v] <= held[v] - int'(rel_now[v]) +
                   int'(sch_rec_valid && out_rec_ready && sch_rec_vno == 3'(v));
      end
      if (sch_rec_valid && out_rec_ready) desc_vno[sch_rec_desc] <= sch_rec_vno;
    end
  end

  // RESTART written in the first access clock of a VNO_CTRL write, taken if HALTED is set in
  // that clock and kept until HALTED clears
  logic access_before;
  logic [NV-1:0] restart_write;
  logic [NV-1:0] restart_taken;
  logic [NV-1:0] error_resp;

  always_comb begin
    for (int v = 0; v < NV; v++) begin
      restart_write[v] = psel && penable && !access_before && pwrite && pstrb == 4'hF &&
                         paddr[19:2] == 18'((20'h400 + 20'h40 * v) >> 2) && pwdata[1];
      error_resp[v] = m_axi_bvalid && m_axi_bready && m_axi_bresp[1] && m_axi_bid == 3'(v);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_before <= 1'b0;
      restart_taken <= '0;
    end else begin
      access_before <= psel && penable && !pready;
      restart_taken <= ring_halted & (restart_taken | restart_write);
    end
  end

  genvar gv;
  generate
    for (gv = 0; gv < NV; gv++) begin : g_halt
      // an error response halts the ring in the next clock, and nothing else does
      a_halt_on_error :
      assert property (@(posedge clk) disable iff (!rst_n) error_resp[gv] |=> ring_halted[gv]);
      a_halt_only_on_error :
      assert property (@(posedge clk) disable iff (!rst_n)
        ring_halted[gv] && !$past(ring_halted[gv]) |-> $past(error_resp[gv]));
      // HALTED clears only after a restart was taken and with no record of the VNO left in out
      a_clear_asked :
      assert property (@(posedge clk) disable iff (!rst_n)
        $past(ring_halted[gv]) && !ring_halted[gv] |-> $past(restart_taken[gv]));
      a_clear_empty :
      assert property (@(posedge clk) disable iff (!rst_n)
        $past(ring_halted[gv]) && !ring_halted[gv] |-> $past(empty[gv]));
      // and it does clear once both hold
      a_restart_clears :
      assert property (@(posedge clk) disable iff (!rst_n)
        (restart_taken[gv] && ring_halted[gv] && empty[gv])[*2] |=> !ring_halted[gv]);
    end
  endgenerate

endmodule

bind dbd_out dbd_out_sva u_out_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pready       (pready),
    .pslverr      (pslverr),
    .prdata       (prdata),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .ring_base    (ring_base),
    .ring_log2    (ring_log2),
    .ring_stride  (ring_stride),
    .slot_valid   (slot_valid),
    .start_valid  (start_valid),
    .start_vno    (start_vno),
    .out_rel_valid(out_rel_valid),
    .out_rel_desc (out_rel_desc),
    .sch_rec_valid(sch_rec_valid),
    .sch_rec_desc (sch_rec_desc),
    .sch_rec_vno  (sch_rec_vno),
    .out_rec_ready(out_rec_ready),
    .ring_halted  (ring_halted)
);

// AXI WRITE RESPONSES
// Checked at the ports of dbd_out, so every bench that holds it checks its AXI subordinate as well
// as the manager. A burst is complete once its address and its last beat are both taken, and it is
// owed exactly one response from the next clock on. Pairing is by order, because AXI4 W beats carry
// no ID. Reset drops whatever is outstanding.
module dbd_out_bresp_sva #(
    parameter int NV = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [2:0] m_axi_awid,
    input logic [31:0] m_axi_awaddr,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic m_axi_awlock,
    input logic [3:0] m_axi_awcache,
    input logic [2:0] m_axi_awprot,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [7:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [2:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [NV*26-1:0] ring_base,
    input logic [NV*8-1:0] ring_stride,
    input logic sch_rec_valid,
    input logic out_rec_ready,
    input logic [2:0] sch_rec_vno
);

  // FIXED FIELDS
  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awsize == 3'd3 && m_axi_awburst == 2'b01 && !m_axi_awlock &&
    m_axi_awcache == 4'b0010 && m_axi_awprot == 3'd0);
  a_wstrb_full :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == 8'hFF);
  // EXOKAY answers only exclusive accesses, and the block makes none
  a_bresp_legal :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> m_axi_bresp != 2'b01);

  // BURSTS AND RESPONSES PER ID
  logic [2:0] aw_open[$];  // addresses still waiting for their last beat
  int last_ahead;  // last beats taken ahead of their address
  longint completed[NV];
  longint answered[NV];
  longint started[NV];  // records begun on the bus, by the first burst of a ring entry
  longint accepted[NV];  // records taken from dbd_sch
  int record_open[NV][$];  // per record of an ID, bursts not yet answered, oldest first

  function automatic logic entry_start(input int vno, input logic [31:0] addr);
    longint base;
    longint stride;
    base   = longint'({ring_base[vno*26+:26], 6'd0});
    stride = longint'(ring_stride[vno*8+:8]) * 64;
    return (stride != 0) && ((longint'(addr) - base) % stride == 0);
  endfunction

  function automatic int records_waiting(input int vno);
    int count = 0;
    foreach (record_open[vno][k]) if (record_open[vno][k] != 0) count++;
    return count;
  endfunction

  // The checks read the state left by earlier clocks before this clock's handshakes update it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open.delete();
      last_ahead = 0;
      for (int v = 0; v < NV; v++) begin
        completed[v] = 0;
        answered[v]  = 0;
        started[v]   = 0;
        accepted[v]  = 0;
        record_open[v].delete();
      end
    end else begin
      // response
      if (m_axi_bvalid) begin
        a_b_owed :
        assert (completed[m_axi_bid] > answered[m_axi_bid])
        else $error("BVALID for ID %0d, which has %0d complete bursts and %0d responses", m_axi_bid,
                    completed[m_axi_bid], answered[m_axi_bid]);
      end
      if (m_axi_bvalid && m_axi_bready) begin
        automatic int v = int'(m_axi_bid);
        automatic bit taken = 1'b0;
        answered[v]++;
        a_b_count :
        assert (answered[v] <= completed[v])
        else $error("ID %0d has %0d responses for %0d complete bursts", v, answered[v], completed[v]);
        foreach (record_open[v][k]) begin
          if (!taken && record_open[v][k] != 0) begin
            record_open[v][k]--;
            taken = 1'b1;
          end
        end
        while (record_open[v].size() > 1 && record_open[v][0] == 0) void'(record_open[v].pop_front());
      end

      // address
      if (m_axi_awvalid && m_axi_awready) begin
        automatic int v = int'(m_axi_awid);
        aw_open.push_back(m_axi_awid);
        if (entry_start(v, m_axi_awaddr) || record_open[v].size() == 0) begin
          a_id_is_vno :
          assert (started[v] < accepted[v])
          else $error("record %0d started with ID %0d, but dbd_sch gave only %0d records of VNO %0d",
                      started[v] + 1, v, accepted[v], v);
          started[v]++;
          record_open[v].push_back(1);
        end else begin
          record_open[v][$]++;
        end
        a_two_records :
        assert (records_waiting(v) <= 2)
        else $error("ID %0d has bursts of %0d records waiting for responses", v, records_waiting(v));
      end
      if (sch_rec_valid && out_rec_ready) accepted[sch_rec_vno]++;

      // data
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) last_ahead++;
      while (aw_open.size() != 0 && last_ahead != 0) begin
        completed[aw_open.pop_front()]++;
        last_ahead--;
      end

    end
  end

  // END OF TEST
  // Every complete burst has its response, and no address or last beat waits for its partner.
  final begin
    for (int v = 0; v < NV; v++) begin
      if (completed[v] != answered[v])
        $display("FAIL axi: ID %0d ends with %0d complete bursts and %0d responses", v, completed[v],
                 answered[v]);
    end
    if (aw_open.size() != 0 || last_ahead != 0)
      $display("FAIL axi: %0d addresses without their last beat and %0d last beats without their address",
               aw_open.size(), last_ahead);
  end

endmodule

bind dbd_out dbd_out_bresp_sva u_out_bresp_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awlock (m_axi_awlock),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .ring_base    (ring_base),
    .ring_stride  (ring_stride),
    .sch_rec_valid(sch_rec_valid),
    .out_rec_ready(out_rec_ready),
    .sch_rec_vno  (sch_rec_vno)
);

module dbd_out_rec_sva #(
    parameter int DEPTH = 2
) (
    input logic clk,
    input logic rst_n,
    input logic out_rd_req,
    input logic sch_out_gnt,
    input logic [6:0] out_rd_word,
    input logic [6:0] out_rd_page,
    input logic sch_out_rvalid,
    input logic [1:0] wordq_count,
    input logic [1:0] fetch_inflight,
    input logic [4:0] fetch_need,
    input logic wordq_push,
    input logic wordq_pop,
    input logic beat_closes,
    input logic [2:0] bld_state,
    input logic [6:0] bld_beat,
    input logic [4:0] setup_len
);

  // WORD QUEUE
  a_wordq_credit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(wordq_count) + int'(fetch_inflight) <= DEPTH);
  a_wordq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    wordq_push |-> fetch_inflight != 0 && (int'(wordq_count) < DEPTH || wordq_pop));
  a_wordq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) wordq_pop |-> wordq_count != 0);
  a_rvalid_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sch_out_rvalid |-> fetch_inflight != 0);
  // a burst closes with its last word in hand and nothing more to fetch
  a_burst_close_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_closes |-> fetch_need == 0 && fetch_inflight == 0 && wordq_count <= 1);
  // the first burst of a record holds all 8 metadata beats, so its payload count is not negative
  a_first_burst_meta :
  assert property (@(posedge clk) disable iff (!rst_n)
    bld_state == 3'd4 && bld_beat == 0 |-> setup_len >= 8);
  a_read_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_rd_req && !sch_out_gnt |=> out_rd_req && $stable(out_rd_word) && $stable(out_rd_page));

endmodule

module dbd_out_track_sva #(
    parameter int NV = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NV-1:0] ring_halted,
    input logic [NV-1:0] restart_pend
);

  a_pend_halted :
  assert property (@(posedge clk) disable iff (!rst_n) (restart_pend & ~ring_halted) == '0);

endmodule

module dbd_out_axi_sva #(
    parameter int DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic wfifo_push,
    input logic wfifo_last,
    input logic w_load,
    input logic [5:0] wfifo_count,
    input logic [5:0] wfifo_bursts,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_wlast
);

  // W DATA FIFO
  a_wfifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) wfifo_push |-> int'(wfifo_count) < DEPTH);
  a_wfifo_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) w_load |-> wfifo_count != 0);
  a_wfifo_bursts :
  assert property (@(posedge clk) disable iff (!rst_n) wfifo_bursts <= wfifo_count);
  // no gap inside a burst while the subordinate is ready
  a_w_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && m_axi_wready && !m_axi_wlast |=> m_axi_wvalid);

endmodule

bind dbd_out_rec dbd_out_rec_sva u_out_rec_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .out_rd_req    (out_rd_req),
    .sch_out_gnt   (sch_out_gnt),
    .out_rd_word   (out_rd_word),
    .out_rd_page   (out_rd_page),
    .sch_out_rvalid(sch_out_rvalid),
    .wordq_count   (wordq_count),
    .fetch_inflight(fetch_inflight),
    .fetch_need    (fetch_need),
    .wordq_push    (wordq_push),
    .wordq_pop     (wordq_pop),
    .beat_closes   (beat_closes),
    .bld_state     (bld_state),
    .bld_beat      (bld_beat),
    .setup_len     (setup_len)
);

bind dbd_out_axi dbd_out_axi_sva u_out_axi_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .wfifo_push  (wfifo_push),
    .wfifo_last  (wfifo_last),
    .w_load      (w_load),
    .wfifo_count (wfifo_count),
    .wfifo_bursts(wfifo_bursts),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_wlast (m_axi_wlast)
);

bind dbd_out_track dbd_out_track_sva u_out_track_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .ring_halted (ring_halted),
    .restart_pend(restart_pend)
);
