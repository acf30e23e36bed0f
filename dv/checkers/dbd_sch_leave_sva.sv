module dbd_sch_leave_sva #(
    parameter int NV = 8,
    parameter int ND = 128
) (
    input logic clk,
    input logic rst_n,
    input logic [NV-1:0] cfg_vno_en,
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
    input logic done_flush_valid,
    input logic [6:0] done_flush_desc,
    input logic queue_flush_valid,
    input logic [6:0] queue_flush_desc,
    input logic out_rel_valid,
    input logic [6:0] out_rel_desc,
    input logic [NV*7-1:0] sch_vno_pages,
    input logic [1:0] adm_state,
    input logic [6:0] req_desc,
    input logic [ND-1:0] desc_busy,
    input logic [ND-1:0] desc_long,
    input logic [2:0] desc_vno[ND],
    input logic [3:0] desc_code[ND],
    input logic [ND-1:0] pend,
    input logic [1:0] pend_reason[ND],
    input logic [6:0] desc_pick,
    input logic desc_any,
    input logic [6:0] pend_pick,
    input logic pend_any,
    input logic [1:0] free_state,
    input logic [6:0] free_desc,
    input logic [2:0] free_vno,
    input logic [1:0] free_reason,
    input logic [2:0] free_pages,
    input logic [2:0] free_issued,
    input logic free_clear
);

  localparam logic [1:0] ADM_IDLE = 2'd0;
  localparam logic [1:0] ADM_ALLOC = 2'd2;
  localparam logic [1:0] FREE_IDLE = 2'd0;
  localparam logic [1:0] FREE_PAGES = 2'd1;
  localparam logic [1:0] FREE_END = 2'd2;
  localparam logic [1:0] REASON_RELEASE = 2'd0;
  localparam logic [1:0] REASON_QUOTA = 2'd1;
  localparam logic [1:0] REASON_OVERRUN = 2'd2;
  localparam logic [1:0] REASON_FLUSHED = 2'd3;

  // REQUEST AND DESCRIPTORS SEEN AT THE PORTS
  // Per descriptor: the VNO, code and length of the request it answered, whether it is held
  // between its granted answer and its end, and the reason of its end.
  logic [2:0] req_vno;
  logic [3:0] req_code;
  logic req_long;
  logic [ND-1:0] held;
  logic [2:0] seen_vno[ND];
  logic [3:0] seen_code[ND];
  logic [ND-1:0] seen_long;
  logic [1:0] seen_reason[ND];

  always_ff @(posedge clk) begin
    if (hdr_adm_valid && sch_adm_ready) begin
      req_vno  <= hdr_adm_vno;
      req_code <= hdr_adm_mc[5:2];
      req_long <= hdr_adm_mc[14];
    end
    if (sch_adm_valid) begin
      seen_vno[sch_adm_desc]  <= req_vno;
      seen_code[sch_adm_desc] <= req_code;
      seen_long[sch_adm_desc] <= req_long;
      if (!sch_adm_grant) seen_reason[sch_adm_desc] <= REASON_QUOTA;
    end
    if (dmp_end_valid && dmp_end_code == 2'd1) seen_reason[dmp_end_desc] <= REASON_OVERRUN;
    if (dmp_end_valid && dmp_end_code == 2'd0 && !cfg_vno_en[seen_vno[dmp_end_desc]]) begin
      seen_reason[dmp_end_desc] <= REASON_FLUSHED;
    end
    if (done_flush_valid) seen_reason[done_flush_desc] <= REASON_FLUSHED;
    if (queue_flush_valid) seen_reason[queue_flush_desc] <= REASON_FLUSHED;
    if (out_rel_valid) seen_reason[out_rel_desc] <= REASON_RELEASE;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      if (sch_adm_valid && sch_adm_grant) held[sch_adm_desc] <= 1'b1;
      if (dmp_end_valid && dmp_end_code == 2'd1) held[dmp_end_desc] <= 1'b0;
      if (dmp_end_valid && dmp_end_code == 2'd0 && !cfg_vno_en[seen_vno[dmp_end_desc]]) begin
        held[dmp_end_desc] <= 1'b0;
      end
      if (done_flush_valid) held[done_flush_desc] <= 1'b0;
      if (queue_flush_valid) held[queue_flush_desc] <= 1'b0;
      if (out_rel_valid) held[out_rel_desc] <= 1'b0;
    end
  end

  // PHASES AND PAGE COUNTS
  logic [ND-1:0] in_alloc;
  logic [ND-1:0] in_answer;
  logic [ND-1:0] in_free;
  logic [ND-1:0] ending;
  logic [1:0] leave_reason[ND];
  logic [2:0] counted[ND];  // pages still in the count of its VNO
  int count_pages[NV];

  always_comb begin
    for (int v = 0; v < NV; v++) count_pages[v] = 0;
    for (int d = 0; d < ND; d++) begin
      in_alloc[d] = adm_state == ADM_ALLOC && req_desc == 7'(d);
      in_answer[d] = sch_adm_valid && sch_adm_desc == 7'(d);
      in_free[d] = free_state != FREE_IDLE && free_desc == 7'(d);
      ending[d] = pend[d] || in_free[d];
      leave_reason[d] = in_free[d] ? free_reason : pend_reason[d];
      if (in_free[d]) counted[d] = free_pages - free_issued + {2'd0, free_clear};
      else if (pend[d] && leave_reason[d] == REASON_QUOTA) counted[d] = 3'd0;
      else counted[d] = desc_long[d] ? 3'd4 : 3'd1;
      if (desc_busy[d]) count_pages[desc_vno[d]] += int'(counted[d]);
    end
  end

  genvar gd;
  genvar gv;
  generate
    for (gd = 0; gd < ND; gd++) begin : g_desc
      logic request;
      assign request = in_alloc[gd] || in_answer[gd];

      i_phase :
      assert property (@(posedge clk) disable iff (!rst_n)
        desc_busy[gd] == (request || held[gd] || ending[gd]));
      i_phase_apart :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
          {in_alloc[gd], in_answer[gd] && sch_adm_grant, held[gd], pend[gd], in_free[gd]}
      ));
      i_deny :
      assert property (@(posedge clk) disable iff (!rst_n)
        in_answer[gd] && !sch_adm_grant |-> pend[gd] && leave_reason[gd] == REASON_QUOTA);
      i_request :
      assert property (@(posedge clk) disable iff (!rst_n)
        desc_busy[gd] && request |->
        desc_code[gd] == req_code && desc_vno[gd] == req_vno && desc_long[gd] == req_long);
      i_answered :
      assert property (@(posedge clk) disable iff (!rst_n)
        desc_busy[gd] && !request |-> desc_code[gd] == seen_code[gd] &&
        desc_vno[gd] == seen_vno[gd] && desc_long[gd] == seen_long[gd]);
      i_reason :
      assert property (@(posedge clk) disable iff (!rst_n)
        desc_busy[gd] && ending[gd] && !request |-> leave_reason[gd] == seen_reason[gd]);
    end

    for (gv = 0; gv < NV; gv++) begin : g_count
      i_used :
      assert property (@(posedge clk) disable iff (!rst_n)
        int'(sch_vno_pages[gv*7+:7]) == count_pages[gv]);
    end
  endgenerate

  // ADMISSION
  i_adm_state : assert property (@(posedge clk) disable iff (!rst_n) adm_state != 2'd3);
  i_adm_ready :
  assert property (@(posedge clk) disable iff (!rst_n) adm_state != ADM_IDLE |-> !sch_adm_ready);
  i_answer_idle :
  assert property (@(posedge clk) disable iff (!rst_n) sch_adm_valid |-> adm_state == ADM_IDLE);
  i_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    adm_state == ADM_ALLOC |-> int'(req_desc) < ND && sch_adm_desc == req_desc && desc_busy[req_desc]);
  i_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
    sch_adm_valid |-> int'(sch_adm_desc) < ND && desc_busy[sch_adm_desc]);
  i_desc_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(desc_pick) < ND && desc_any == !(&desc_busy) && (!desc_any || !desc_busy[desc_pick]));
  i_pend_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(pend_pick) < ND && pend_any == (|pend) && (!pend_any || pend[pend_pick]));

  // FREE ENGINE
  i_free_state : assert property (@(posedge clk) disable iff (!rst_n) free_state != 2'd3);
  i_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_state != FREE_IDLE |-> int'(free_desc) < ND && desc_busy[free_desc] &&
    free_vno == desc_vno[free_desc] && free_issued <= free_pages &&
    free_pages == (free_reason == REASON_QUOTA ? 3'd0 : desc_long[free_desc] ? 3'd4 : 3'd1));
  i_free_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_state == FREE_END |-> free_issued == free_pages);
  i_free_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
    free_clear |-> free_state == FREE_PAGES && free_issued != 3'd0);

endmodule

bind dbd_sch dbd_sch_leave_sva u_sch_leave_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .cfg_vno_en       (cfg_vno_en),
    .hdr_adm_valid    (hdr_adm_valid),
    .sch_adm_ready    (sch_adm_ready),
    .hdr_adm_vno      (hdr_adm_vno),
    .hdr_adm_mc       (hdr_adm_mc),
    .sch_adm_valid    (sch_adm_valid),
    .sch_adm_grant    (sch_adm_grant),
    .sch_adm_desc     (sch_adm_desc),
    .dmp_end_valid    (dmp_end_valid),
    .dmp_end_desc     (dmp_end_desc),
    .dmp_end_code     (dmp_end_code),
    .done_flush_valid (u_adm.done_flush_valid),
    .done_flush_desc  (u_adm.done_flush_desc),
    .queue_flush_valid(u_adm.queue_flush_valid),
    .queue_flush_desc (u_adm.queue_flush_desc),
    .out_rel_valid    (out_rel_valid),
    .out_rel_desc     (out_rel_desc),
    .sch_vno_pages    (sch_vno_pages),
    .adm_state        (u_adm.adm_state),
    .req_desc         (u_adm.req_desc),
    .desc_busy        (u_adm.desc_busy),
    .desc_long        (u_adm.desc_long),
    .desc_vno         (u_adm.desc_vno),
    .desc_code        (u_adm.desc_code),
    .pend             (u_adm.pend),
    .pend_reason      (u_adm.pend_reason),
    .desc_pick        (u_adm.desc_pick),
    .desc_any         (u_adm.desc_any),
    .pend_pick        (u_adm.pend_pick),
    .pend_any         (u_adm.pend_any),
    .free_state       (u_adm.free_state),
    .free_desc        (u_adm.free_desc),
    .free_vno         (u_adm.free_vno),
    .free_reason      (u_adm.free_reason),
    .free_pages       (u_adm.free_pages),
    .free_issued      (u_adm.free_issued),
    .free_clear       (u_adm.free_clear)
);
