module dbd_out_sva #(
    parameter int NV = 8
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic [19:0] paddr,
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
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic [NV*26-1:0] ring_base,
    input logic [NV*4-1:0] ring_log2,
    input logic [NV*8-1:0] ring_stride,
    input logic [NV*2-1:0] slot_valid,
    input logic start_valid,
    input logic [2:0] start_vno,
    input logic out_rel_valid,
    input logic sch_rec_valid,
    input logic out_rec_ready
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
  a_len :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen < 16);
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
  int aw_lens[$];
  int w_lens[$];
  int w_count;
  logic len_bad;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lens.delete();
      w_lens.delete();
      w_count <= 0;
      len_bad <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_lens.push_back(m_axi_awlen + 1);
      if (m_axi_wvalid && m_axi_wready) begin
        if (m_axi_wlast) begin
          w_lens.push_back(w_count + 1);
          w_count <= 0;
        end else begin
          w_count <= w_count + 1;
        end
      end
      len_bad <= 1'b0;
      if (aw_lens.size() != 0 && w_lens.size() != 0) begin
        len_bad <= (aw_lens[0] != w_lens[0]);
        void'(aw_lens.pop_front());
        void'(w_lens.pop_front());
      end
    end
  end
  a_wlast_beat :
  assert property (@(posedge clk) disable iff (!rst_n) !len_bad);
  a_burst_max :
  assert property (@(posedge clk) disable iff (!rst_n) w_count < 16);

  // RECORDS IN FLIGHT
  a_two_per_vno :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_valid |-> !slot_valid[start_vno*2+1]);

  // RECORD HANDSHAKE
  a_rec_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sch_rec_valid |-> out_rec_ready);

endmodule

bind dbd_out dbd_out_sva u_out_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (psel),
    .penable      (penable),
    .paddr        (paddr),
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
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .ring_base    (ring_base),
    .ring_log2    (ring_log2),
    .ring_stride  (ring_stride),
    .slot_valid   (slot_valid),
    .start_valid  (start_valid),
    .start_vno    (start_vno),
    .out_rel_valid(out_rel_valid),
    .sch_rec_valid(sch_rec_valid),
    .out_rec_ready(out_rec_ready)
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
    input logic [NV-1:0] vno_restart,
    input logic [NV-1:0] queue_nonempty,
    input logic drop_valid,
    input logic [2:0] drop_vno,
    input logic [NV*2-1:0] slot_valid,
    input logic [NV-1:0] ring_halted,
    input logic [NV-1:0] restart_pend
);

  // RESTART TAKEN
  // Rebuilt from the ports: a RESTART pulse counts when the ring was halted in the clock of its
  // write, the clock before the pulse, and it is kept until HALTED clears.
  logic [NV-1:0] halted_before;
  logic [NV-1:0] asked;
  logic [NV-1:0] empty;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halted_before <= '0;
      asked <= '0;
    end else begin
      halted_before <= ring_halted;
      asked <= ring_halted & (asked | (vno_restart & halted_before));
    end
  end

  always_comb begin
    for (int v = 0; v < NV; v++) begin
      empty[v] = slot_valid[v*2+:2] == 2'b00 && !queue_nonempty[v] && !(drop_valid && drop_vno == v);
    end
  end

  a_pend_halted :
  assert property (@(posedge clk) disable iff (!rst_n) (restart_pend & ~ring_halted) == '0);

  genvar gv;
  generate
    for (gv = 0; gv < NV; gv++) begin : g_restart
      // a halted ring with a restart taken and no record left in out clears HALTED
      a_restart_clears :
      assert property (@(posedge clk) disable iff (!rst_n)
        asked[gv] && ring_halted[gv] && empty[gv] |=> !ring_halted[gv]);
      // and HALTED clears only after a restart taken
      a_clear_asked :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(ring_halted[gv]) |-> asked[gv]);
    end
  endgenerate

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
    .clk           (clk),
    .rst_n         (rst_n),
    .vno_restart   (vno_restart),
    .queue_nonempty(queue_nonempty),
    .drop_valid    (drop_valid),
    .drop_vno      (drop_vno),
    .slot_valid    (slot_valid),
    .ring_halted   (ring_halted),
    .restart_pend  (restart_pend)
);
