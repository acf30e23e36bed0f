module dbd_sch_release_sva #(
    parameter int NV = 8,
    parameter int ND = 128
) (
    input logic clk,
    input logic rst_n,
    input logic [NV-1:0] cfg_vno_en,
    input logic [NV*20-1:0] cfg_vno_quantum,
    input logic hdr_adm_valid,
    input logic sch_adm_ready,
    input logic [2:0] hdr_adm_vno,
    input logic [16:0] hdr_adm_mc,
    input logic sch_adm_valid,
    input logic sch_adm_grant,
    input logic [6:0] sch_adm_desc,
    input logic dmp_end_valid,
    input logic [6:0] dmp_end_desc,
    input logic [1:0] dmp_end_code,
    input logic sch_resv_valid,
    input logic [2:0] sch_resv_vno,
    input logic sch_dec_valid,
    input logic ldpc_dec_ready,
    input logic [6:0] sch_dec_desc,
    input logic ldpc_done_valid,
    input logic [19:0] ldpc_done_clocks,
    input logic [NV-1:0] out_ring_avail,
    input logic sch_rec_valid,
    input logic out_rec_ready,
    input logic [6:0] sch_rec_desc,
    input logic [2:0] sch_rec_vno,
    input logic out_rel_valid,
    input logic [6:0] out_rel_desc,
    input logic sch_code_rel_valid,
    input logic [3:0] sch_code_rel_id,
    input logic sch_evt_valid,
    input logic [2:0] sch_evt_vno,
    input logic [3:0] sch_evt_code,
    input logic [NV*7-1:0] sch_vno_pages,
    input logic queue_flush_valid,
    input logic [6:0] queue_flush_desc,
    input logic done_flush_valid,
    input logic [NV-1:0] fifo_nonempty,
    input logic [6:0] free_desc
);

  localparam logic [3:0] EVT_QUOTA = 4'd8;
  localparam logic [3:0] EVT_OVERRUN = 4'd5;
  localparam logic [3:0] EVT_FLUSHED = 4'd9;
  localparam logic [3:0] EVT_NONE = 4'd15;  // leaves as a record

  // CODEWORDS
  // Per descriptor: open from its answer to its code release, its VNO, code and pages, and
  // how it must leave. Per VNO, the codewords queued for decode in demapping order.
  logic [ND-1:0] open;
  logic [ND-1:0] recorded;
  logic [ND-1:0] released;
  logic [2:0] desc_vno[ND];
  logic [3:0] desc_code[ND];
  logic [2:0] desc_pages[ND];
  logic [3:0] desc_leave[ND];
  logic [6:0] order[NV][$];
  logic [2:0] req_vno;
  logic [3:0] req_code;
  logic [2:0] req_pages;
  logic req_pending;
  logic [6:0] dispatch_desc;
  logic [2:0] dispatch_vno;

  logic adm_take;
  logic end_done;
  assign adm_take = hdr_adm_valid && sch_adm_ready;
  assign end_done = dmp_end_valid && dmp_end_code == 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open        <= '0;
      recorded    <= '0;
      released    <= '0;
      req_pending <= 1'b0;
      for (int v = 0; v < NV; v++) order[v].delete();
    end else begin
      if (adm_take) begin
        req_pending <= 1'b1;
        req_vno     <= hdr_adm_vno;
        req_code    <= hdr_adm_mc[5:2];
        req_pages   <= hdr_adm_mc[14] ? 3'd4 : 3'd1;
      end
      if (sch_adm_valid) begin
        req_pending <= 1'b0;
        open[sch_adm_desc] <= 1'b1;
        recorded[sch_adm_desc] <= 1'b0;
        released[sch_adm_desc] <= 1'b0;
        desc_vno[sch_adm_desc] <= req_vno;
        desc_code[sch_adm_desc] <= req_code;
        desc_pages[sch_adm_desc] <= sch_adm_grant ? req_pages : 3'd0;
        desc_leave[sch_adm_desc] <= sch_adm_grant ? EVT_NONE : EVT_QUOTA;
      end
      if (dmp_end_valid && dmp_end_code == 2'd1) desc_leave[dmp_end_desc] <= EVT_OVERRUN;
      if (end_done) begin
        if (cfg_vno_en[desc_vno[dmp_end_desc]]) order[desc_vno[dmp_end_desc]].push_back(dmp_end_desc);
        else desc_leave[dmp_end_desc] <= EVT_FLUSHED;
      end
      if (sch_resv_valid && order[sch_resv_vno].size() != 0) begin
        void'(order[sch_resv_vno].pop_front());
      end
      if (queue_flush_valid) begin
        desc_leave[queue_flush_desc] <= EVT_FLUSHED;
        if (order[desc_vno[queue_flush_desc]].size() != 0) begin
          void'(order[desc_vno[queue_flush_desc]].pop_front());
        end
      end
      if (done_flush_valid) desc_leave[dispatch_desc] <= EVT_FLUSHED;
      if (sch_rec_valid && out_rec_ready) recorded[sch_rec_desc] <= 1'b1;
      if (out_rel_valid) released[out_rel_desc] <= 1'b1;
      if (sch_code_rel_valid) open[free_desc] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (sch_resv_valid) begin
      dispatch_desc <= sch_dec_desc;
      dispatch_vno  <= sch_resv_vno;
    end
  end

  // ORDER
  // A dispatch takes the oldest demapped codeword of its VNO, a flush takes the oldest of a
  // disabled VNO, and a record request names the codeword dispatched last.
  a_dispatch_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_resv_valid |-> order[sch_resv_vno].size() != 0 && sch_dec_desc == order[sch_resv_vno][0]);
  a_flush_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    queue_flush_valid |-> order[desc_vno[queue_flush_desc]].size() != 0 &&
    queue_flush_desc == order[desc_vno[queue_flush_desc]][0]);
  a_rec_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_rec_valid |-> sch_rec_desc == dispatch_desc && sch_rec_vno == dispatch_vno &&
    desc_vno[sch_rec_desc] == sch_rec_vno);

  // EXACTLY ONCE
  // An answer takes a descriptor that has left, and the code release of a descriptor comes
  // once, for a released record with no event, or with the one drop event it must count.
  a_answer_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) sch_adm_valid |-> !open[sch_adm_desc]);
  a_rec_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_rec_valid && out_rec_ready |-> open[sch_rec_desc] && !recorded[sch_rec_desc] &&
    desc_leave[sch_rec_desc] == EVT_NONE);
  a_evt_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) sch_evt_valid |-> sch_code_rel_valid);
  a_leave_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_code_rel_valid |-> open[free_desc] && sch_code_rel_id == desc_code[free_desc]);
  a_leave_record :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_code_rel_valid && recorded[free_desc] |-> released[free_desc] && !sch_evt_valid);
  a_leave_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_code_rel_valid && !recorded[free_desc] |-> sch_evt_valid &&
    sch_evt_vno == desc_vno[free_desc] && sch_evt_code == desc_leave[free_desc]);

  // PAGES
  // A VNO holds no more pages than its open codewords and its pending request need.
  int open_pages[NV];
  always_comb begin
    for (int v = 0; v < NV; v++) open_pages[v] = 0;
    for (int d = 0; d < ND; d++) if (open[d]) open_pages[desc_vno[d]] += int'(desc_pages[d]);
    if (req_pending) open_pages[req_vno] += int'(req_pages);
  end

  genvar gv;
  generate
    for (gv = 0; gv < NV; gv++) begin : g_pages
      a_pages_open :
      assert property (@(posedge clk) disable iff (!rst_n)
        int'(sch_vno_pages[gv*7+:7]) <= open_pages[gv]);
    end
  endgenerate

  // DISPATCH WAIT
  // While a VNO stays eligible, the decoder clocks charged to the other VNOs stay within the
  // sum over them of quantum + C, with C the largest charge seen for each VNO. The check
  // applies only while every quantum has covered its C since reset, because a deficit left
  // from a smaller quantum can fall below -C.
  logic [19:0] cost[NV];
  logic [31:0] charged[NV];
  logic quanta_cover;
  logic quanta_held;
  logic [31:0] others[NV];

  always_comb begin
    quanta_cover = 1'b1;
    for (int u = 0; u < NV; u++) begin
      if (cfg_vno_quantum[u*20+:20] < cost[u]) quanta_cover = 1'b0;
    end
    for (int v = 0; v < NV; v++) begin
      others[v] = 0;
      for (int u = 0; u < NV; u++) begin
        if (u != v) others[v] += 32'(cfg_vno_quantum[u*20+:20]) + 32'(cost[u]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quanta_held <= 1'b1;
      for (int v = 0; v < NV; v++) begin
        cost[v]    <= 20'd1;
        charged[v] <= 0;
      end
    end else begin
      if (!quanta_cover) quanta_held <= 1'b0;
      if (ldpc_done_valid && ldpc_done_clocks > cost[dispatch_vno]) begin
        cost[dispatch_vno] <= ldpc_done_clocks;
      end
      for (int v = 0; v < NV; v++) begin
        if (!(cfg_vno_en[v] && fifo_nonempty[v] && out_ring_avail[v]) ||
            (sch_resv_valid && sch_resv_vno == 3'(v)) || $changed(cfg_vno_quantum)) begin
          charged[v] <= 0;
        end else if (ldpc_done_valid && dispatch_vno != 3'(v)) begin
          charged[v] <= charged[v] + 32'(ldpc_done_clocks);
        end
      end
    end
  end

  generate
    for (gv = 0; gv < NV; gv++) begin : g_wait
      a_wait_decoder :
      assert property (@(posedge clk) disable iff (!rst_n)
        quanta_cover && quanta_held |-> charged[gv] <= others[gv]);
    end
  endgenerate

endmodule

bind dbd_sch dbd_sch_release_sva u_sch_release_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_vno_en        (cfg_vno_en),
    .cfg_vno_quantum   (cfg_vno_quantum),
    .hdr_adm_valid     (hdr_adm_valid),
    .sch_adm_ready     (sch_adm_ready),
    .hdr_adm_vno       (hdr_adm_vno),
    .hdr_adm_mc        (hdr_adm_mc),
    .sch_adm_valid     (sch_adm_valid),
    .sch_adm_grant     (sch_adm_grant),
    .sch_adm_desc      (sch_adm_desc),
    .dmp_end_valid     (dmp_end_valid),
    .dmp_end_desc      (dmp_end_desc),
    .dmp_end_code      (dmp_end_code),
    .sch_resv_valid    (sch_resv_valid),
    .sch_resv_vno      (sch_resv_vno),
    .sch_dec_valid     (sch_dec_valid),
    .ldpc_dec_ready    (ldpc_dec_ready),
    .sch_dec_desc      (sch_dec_desc),
    .ldpc_done_valid   (ldpc_done_valid),
    .ldpc_done_clocks  (ldpc_done_clocks),
    .out_ring_avail    (out_ring_avail),
    .sch_rec_valid     (sch_rec_valid),
    .out_rec_ready     (out_rec_ready),
    .sch_rec_desc      (sch_rec_desc),
    .sch_rec_vno       (sch_rec_vno),
    .out_rel_valid     (out_rel_valid),
    .out_rel_desc      (out_rel_desc),
    .sch_code_rel_valid(sch_code_rel_valid),
    .sch_code_rel_id   (sch_code_rel_id),
    .sch_evt_valid     (sch_evt_valid),
    .sch_evt_vno       (sch_evt_vno),
    .sch_evt_code      (sch_evt_code),
    .sch_vno_pages     (sch_vno_pages),
    .queue_flush_valid (queue_flush_valid),
    .queue_flush_desc  (queue_flush_desc),
    .done_flush_valid  (done_flush_valid),
    .fifo_nonempty     (fifo_nonempty),
    .free_desc         (u_adm.free_desc)
);
