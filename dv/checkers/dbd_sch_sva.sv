module dbd_sch_sva #(
    parameter int NV = 8,
    parameter int DW = 7
) (
    input logic clk,
    input logic rst_n,
    input logic hdr_adm_valid,
    input logic sch_adm_ready,
    input logic [2:0] hdr_adm_vno,
    input logic [16:0] hdr_adm_mc,
    input logic sch_adm_valid,
    input logic [DW-1:0] sch_adm_desc,
    input logic [NV-1:0] cfg_vno_en,
    input logic [NV-1:0] out_ring_avail,
    input logic dmp_end_valid,
    input logic [DW-1:0] dmp_end_desc,
    input logic [1:0] dmp_end_code,
    input logic sch_resv_valid,
    input logic [2:0] sch_resv_vno,
    input logic queue_flush_valid,
    input logic [DW-1:0] queue_flush_desc,
    input logic dmp_wr_req,
    input logic sch_dmp_gnt,
    input logic [DW-1:0] dmp_wr_desc,
    input logic [6:0] dmp_wr_word,
    input logic ldpc_rd_req,
    input logic sch_ldpc_rgnt,
    input logic sch_ldpc_rvalid,
    input logic ldpc_wr_req,
    input logic sch_ldpc_wgnt,
    input logic out_rd_req,
    input logic sch_out_gnt,
    input logic sch_out_rvalid,
    input logic [6:0] out_rd_word,
    input logic sch_dec_valid,
    input logic ldpc_dec_ready,
    input logic [DW-1:0] sch_dec_desc,
    input logic [32:0] sch_dec_dir,
    input logic ldpc_done_valid,
    input logic [DW-1:0] ldpc_done_desc,
    input logic [1:0] drr_state,
    input logic sch_rec_valid,
    input logic out_rec_ready,
    input logic [DW-1:0] sch_rec_desc,
    input logic [6:0] sch_rec_page,
    input logic [15:0] sch_rec_bytes,
    input logic [127:0] desc_busy,
    input logic [127:0] desc_long
);

  // ADMISSION
  a_adm_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_adm_valid && !sch_adm_ready |=> hdr_adm_valid && $stable(hdr_adm_vno) && $stable(hdr_adm_mc));
  a_adm_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdr_adm_valid && sch_adm_ready |-> ##[1:16] sch_adm_valid);

  // BUFFER PORT
  // Requests in priority order from bit 0 (dmp write, ldpc write, ldpc read, out read). The
  // lowest set bit is the one request that may be granted.
  logic [3:0] port_req;
  logic [3:0] port_gnt;
  assign port_req = {out_rd_req, ldpc_rd_req, ldpc_wr_req, dmp_wr_req};
  assign port_gnt = {sch_out_gnt, sch_ldpc_rgnt, sch_ldpc_wgnt, sch_dmp_gnt};

  a_port_priority :
  assert property (@(posedge clk) disable iff (!rst_n) port_gnt == (port_req & (~port_req + 4'd1)));
  a_ldpc_rdata :
  assert property (@(posedge clk) disable iff (!rst_n) sch_ldpc_rgnt |-> ##3 sch_ldpc_rvalid);
  a_ldpc_rvalid_src :
  assert property (@(posedge clk) disable iff (!rst_n) sch_ldpc_rvalid |-> $past(sch_ldpc_rgnt, 3));
  a_out_rdata :
  assert property (@(posedge clk) disable iff (!rst_n) sch_out_gnt |-> ##3 sch_out_rvalid);
  a_out_rvalid_src :
  assert property (@(posedge clk) disable iff (!rst_n) sch_out_rvalid |-> $past(sch_out_gnt, 3));
  a_out_word :
  assert property (@(posedge clk) disable iff (!rst_n) out_rd_req |-> out_rd_word < 24);
  a_dmp_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    dmp_wr_req |-> desc_busy[dmp_wr_desc] &&
    (desc_long[dmp_wr_desc] ? dmp_wr_word < 96 : dmp_wr_word < 24));

  // QUEUES
  // Per VNO, the codewords that finished demapping with DONE while enabled, less those dispatched
  // and flushed. Dispatches and flushes show one clock after they leave the FIFO, so the pushes
  // are counted one clock late too, and each count is that of the FIFO in the previous clock.
  logic [2:0] desc_vno[1 << DW];
  logic [2:0] request_vno;
  logic [2:0] end_vno;
  logic [2:0] flush_vno;
  logic push;
  logic push_late;
  logic [2:0] push_late_vno;
  int queued[NV];
  logic [NV-1:0] queue_short;
  logic [NV-1:0] enabled_last;
  logic [NV-1:0] avail_last;

  assign end_vno = desc_vno[dmp_end_desc];
  assign flush_vno = desc_vno[queue_flush_desc];
  assign push = dmp_end_valid && dmp_end_code == 2'd0 && cfg_vno_en[end_vno];

  always_ff @(posedge clk) begin
    if (hdr_adm_valid && sch_adm_ready) request_vno <= hdr_adm_vno;
    if (sch_adm_valid) desc_vno[sch_adm_desc] <= request_vno;
    enabled_last <= cfg_vno_en;
    avail_last   <= out_ring_avail;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_late <= 1'b0;
      for (int v = 0; v < NV; v++) queued[v] <= 0;
    end else begin
      push_late     <= push;
      push_late_vno <= end_vno;
      for (int v = 0; v < NV; v++) begin
        queued[v] <= queued[v] + int'(push_late && push_late_vno == v) -
                     int'(sch_resv_valid && sch_resv_vno == v) -
                     int'(queue_flush_valid && flush_vno == v);
      end
    end
  end

  always_comb begin
    for (int v = 0; v < NV; v++) begin
      queue_short[v] = queued[v] < int'(sch_resv_valid && sch_resv_vno == v) +
                                   int'(queue_flush_valid && flush_vno == v);
    end
  end

  // a dispatch or flush takes a queued codeword, and both in one clock need two
  a_queue_count :
  assert property (@(posedge clk) disable iff (!rst_n) queue_short == '0);
  // eligible in the clock of the pop
  a_dispatch_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_resv_valid |-> enabled_last[sch_resv_vno] && avail_last[sch_resv_vno]);
  a_flush_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_flush_valid |-> !enabled_last[flush_vno]);

  // DISPATCH, COMPLETION, RECORD
  a_dec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_dec_valid && !ldpc_dec_ready |=> sch_dec_valid && $stable(sch_dec_desc) && $stable(sch_dec_dir));
  a_done_in_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldpc_done_valid |-> drr_state == 2'd2 && ldpc_done_desc == sch_dec_desc);
  a_ldpc_in_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldpc_rd_req || ldpc_wr_req |-> drr_state == 2'd2);
  a_rec_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_rec_valid && !out_rec_ready |=> sch_rec_valid && $stable(sch_rec_desc) &&
    $stable(sch_rec_page) && $stable(sch_rec_bytes));
  a_rec_page :
  assert property (@(posedge clk) disable iff (!rst_n) sch_rec_valid |-> sch_rec_page < 85);

endmodule

module dbd_sch_adm_sva #(
    parameter int NV = 8,
    parameter int NP = 85,
    parameter int ND = 128
) (
    input logic clk,
    input logic rst_n,
    input logic [NP-1:0] page_used,
    input logic [6:0] free_count,
    input logic [NV*7-1:0] sch_vno_pages,
    input logic [NV*7-1:0] cfg_vno_quota,
    input logic [1:0] adm_state,
    input logic [1:0] alloc_index,
    input logic req_long,
    input logic adm_decide,
    input logic desc_any,
    input logic [6:0] desc_pick,
    input logic alloc_step,
    input logic alloc_take,
    input logic [2:0] req_vno,
    input logic [6:0] page_pick,
    input logic free_clear,
    input logic [6:0] pt_rd_page,
    input logic [ND-1:0] desc_busy,
    input logic [ND-1:0] desc_long,
    input logic [ND-1:0] pend,
    input logic pend_any,
    input logic [6:0] pend_pick,
    input logic adm_denied,
    input logic end_abort,
    input logic end_flush,
    input logic [6:0] dmp_end_desc,
    input logic done_flush_valid,
    input logic [6:0] done_flush_desc,
    input logic queue_flush_valid,
    input logic [6:0] queue_flush_desc,
    input logic out_rel_valid,
    input logic [6:0] out_rel_desc
);

  // pages reserved by a grant and not yet taken from the bitmap
  logic [2:0] reserved;
  assign reserved = (adm_state == 2'd2) ? ((req_long ? 3'd4 : 3'd1) - {1'b0, alloc_index}) : 3'd0;

  int used_sum;
  always_comb begin
    used_sum = 0;
    for (int v = 0; v < NV; v++) used_sum += sch_vno_pages[v*7+:7];
  end

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(free_count) + int'(reserved) == NP - $countones(page_used));
  a_used_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
    used_sum == $countones(page_used) + int'(reserved));
  a_take_free_page :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_step |-> !page_used[page_pick]);
  a_free_taken_page :
  assert property (@(posedge clk) disable iff (!rst_n) free_clear |-> page_used[pt_rd_page]);
  a_no_same_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_step && free_clear |-> page_pick != pt_rd_page);
  a_desc_free :
  assert property (@(posedge clk) disable iff (!rst_n) adm_decide |-> !desc_busy[desc_pick]);
  // registered picks always name the lowest entry of their bitmap
  a_page_pick_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
    !page_used[page_pick] || (&page_used));
  a_page_pick_below :
  assert property (@(posedge clk) disable iff (!rst_n)
    (~page_used & ((NP'(1) << page_pick) - NP'(1))) == '0);
  a_desc_pick_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_any == !(&desc_busy) && (!desc_any || !desc_busy[desc_pick]) &&
    (~desc_busy & ((ND'(1) << desc_pick) - ND'(1))) == '0);
  a_pend_pick_lowest :
  assert property (@(posedge clk) disable iff (!rst_n)
    pend_any == (|pend) && (!pend_any || pend[pend_pick]) &&
    (pend & ((ND'(1) << pend_pick) - ND'(1))) == '0);
  a_desc_never_short :
  assert property (@(posedge clk) disable iff (!rst_n) adm_state == 2'd1 |-> desc_any);

  // QUOTA
  // A grant keeps used(v) within the quota of its decision clock. A quota written in that clock
  // reaches the port in the first allocation clock, where no page may be taken above it.
  genvar gv;
  generate
    for (gv = 0; gv < NV; gv++) begin : g_quota
      a_quota :
      assert property (@(posedge clk) disable iff (!rst_n)
        sch_vno_pages[gv*7+:7] > $past(sch_vno_pages[gv*7+:7]) |->
        sch_vno_pages[gv*7+:7] <= $past(cfg_vno_quota[gv*7+:7]));
    end
  endgenerate
  a_quota_take :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_take && alloc_index == 2'd0 |-> sch_vno_pages[req_vno*7+:7] <= cfg_vno_quota[req_vno*7+:7]);

  // EVERY DESCRIPTOR ENDS EXACTLY ONCE
  logic [ND-1:0] ended;
  logic [ND-1:0] mark;
  always_comb begin
    mark = '0;
    if (adm_denied) mark[desc_pick] = 1'b1;
    if (end_abort || end_flush) mark[dmp_end_desc] = 1'b1;
    if (done_flush_valid) mark[done_flush_desc] = 1'b1;
    if (queue_flush_valid) mark[queue_flush_desc] = 1'b1;
    if (out_rel_valid) mark[out_rel_desc] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ended <= '0;
    else begin
      ended <= ended | mark;
      if (adm_decide) ended[desc_pick] <= adm_denied;
    end
  end

  // a descriptor taken in this clock starts afresh
  logic [ND-1:0] ended_now;
  assign ended_now = adm_decide ? (ended & ~(ND'(1) << desc_pick)) : ended;

  a_end_once :
  assert property (@(posedge clk) disable iff (!rst_n) (mark & ended_now) == '0);
  a_end_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mark & ~desc_busy & ~({ND{adm_denied}} & (ND'(1) << desc_pick))) == '0);
  a_end_sources_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    $countones(mark) == int'(adm_denied) + int'(end_abort || end_flush) + int'(done_flush_valid) +
    int'(queue_flush_valid) + int'(out_rel_valid));
endmodule

module dbd_sch_drr_sva #(
    parameter int NV = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [NV*20-1:0] cfg_vno_quantum,
    input logic [21:0] round_deficit,
    input logic scan_pop,
    input logic sch_resv_valid,
    input logic [2:0] sch_resv_vno,
    input logic sch_dec_valid
);

  // Every visit starts at a deficit of zero or below and adds its quantum once, and a charge
  // only lowers it, so the deficit of a dispatch lies in (0, quantum]. The largest quantum
  // since reset bounds it whatever the quantum was when the visit began.
  int quantum_top[NV];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < NV; v++) quantum_top[v] <= 0;
    end else begin
      for (int v = 0; v < NV; v++) begin
        if (int'(cfg_vno_quantum[v*20+:20]) > quantum_top[v]) begin
          quantum_top[v] <= int'(cfg_vno_quantum[v*20+:20]);
        end
      end
    end
  end

  a_deficit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    $signed(round_deficit) > -22'sd1048576 && $signed(round_deficit) < 22'sd1048576);
  // the pointer stays on the dispatched VNO until its decoding ends
  a_dispatch_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_resv_valid |-> $signed(round_deficit) > 0 &&
    int'($signed(round_deficit)) <= quantum_top[sch_resv_vno]);
  a_resv_then_dispatch :
  assert property (@(posedge clk) disable iff (!rst_n) scan_pop |=> sch_resv_valid ##1 sch_dec_valid);

endmodule

bind dbd_sch dbd_sch_sva u_sch_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .hdr_adm_valid    (hdr_adm_valid),
    .sch_adm_ready    (sch_adm_ready),
    .hdr_adm_vno      (hdr_adm_vno),
    .hdr_adm_mc       (hdr_adm_mc),
    .sch_adm_valid    (sch_adm_valid),
    .sch_adm_desc     (sch_adm_desc),
    .cfg_vno_en       (cfg_vno_en),
    .out_ring_avail   (out_ring_avail),
    .dmp_end_valid    (dmp_end_valid),
    .dmp_end_desc     (dmp_end_desc),
    .dmp_end_code     (dmp_end_code),
    .sch_resv_valid   (sch_resv_valid),
    .sch_resv_vno     (sch_resv_vno),
    .queue_flush_valid(queue_flush_valid),
    .queue_flush_desc (queue_flush_desc),
    .dmp_wr_req       (dmp_wr_req),
    .sch_dmp_gnt      (sch_dmp_gnt),
    .dmp_wr_desc      (dmp_wr_desc),
    .dmp_wr_word      (dmp_wr_word),
    .ldpc_rd_req      (ldpc_rd_req),
    .sch_ldpc_rgnt    (sch_ldpc_rgnt),
    .sch_ldpc_rvalid  (sch_ldpc_rvalid),
    .ldpc_wr_req      (ldpc_wr_req),
    .sch_ldpc_wgnt    (sch_ldpc_wgnt),
    .out_rd_req       (out_rd_req),
    .sch_out_gnt      (sch_out_gnt),
    .sch_out_rvalid   (sch_out_rvalid),
    .out_rd_word      (out_rd_word),
    .sch_dec_valid    (sch_dec_valid),
    .ldpc_dec_ready   (ldpc_dec_ready),
    .sch_dec_desc     (sch_dec_desc),
    .sch_dec_dir      (sch_dec_dir),
    .ldpc_done_valid  (ldpc_done_valid),
    .ldpc_done_desc   (ldpc_done_desc),
    .drr_state        (u_drr.drr_state),
    .sch_rec_valid    (sch_rec_valid),
    .out_rec_ready    (out_rec_ready),
    .sch_rec_desc     (sch_rec_desc),
    .sch_rec_page     (sch_rec_page),
    .sch_rec_bytes    (sch_rec_bytes),
    .desc_busy        (u_adm.desc_busy),
    .desc_long        (u_adm.desc_long)
);

bind dbd_sch_adm dbd_sch_adm_sva u_adm_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .page_used        (page_used),
    .free_count       (free_count),
    .sch_vno_pages    (sch_vno_pages),
    .cfg_vno_quota    (cfg_vno_quota),
    .adm_state        (adm_state),
    .alloc_index      (alloc_index),
    .req_long         (req_long),
    .adm_decide       (adm_decide),
    .desc_any         (desc_any),
    .desc_pick        (desc_pick),
    .alloc_step       (alloc_step),
    .alloc_take       (alloc_take),
    .req_vno          (req_vno),
    .page_pick        (page_pick),
    .free_clear       (free_clear),
    .pt_rd_page       (pt_rd_page),
    .desc_busy        (desc_busy),
    .desc_long        (desc_long),
    .pend             (pend),
    .pend_any         (pend_any),
    .pend_pick        (pend_pick),
    .adm_denied       (adm_denied),
    .end_abort        (end_abort),
    .end_flush        (end_flush),
    .dmp_end_desc     (dmp_end_desc),
    .done_flush_valid (done_flush_valid),
    .done_flush_desc  (done_flush_desc),
    .queue_flush_valid(queue_flush_valid),
    .queue_flush_desc (queue_flush_desc),
    .out_rel_valid    (out_rel_valid),
    .out_rel_desc     (out_rel_desc)
);

bind dbd_sch_drr dbd_sch_drr_sva u_drr_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_vno_quantum(cfg_vno_quantum),
    .round_deficit  (round_deficit),
    .scan_pop       (scan_pop),
    .sch_resv_valid (sch_resv_valid),
    .sch_resv_vno   (sch_resv_vno),
    .sch_dec_valid  (sch_dec_valid)
);
