module dbd_sch_leave (
    clk,
    cfg_vno_quota,
    cfg_vno_en,
    hdr_adm_valid,
    hdr_adm_vno,
    hdr_adm_long,
    dmp_end_valid,
    dmp_end_desc,
    dmp_end_code,
    out_rel_valid,
    out_rel_desc
);

  `include "dbd_defs.vh"
  `include "dbd_sch_defs.vh"

  localparam int NV = DBD_NVNO;
  localparam int ND = DBD_NDESC;
  localparam int QUEUE = 4;  // largest quota
  localparam int SEQ_W = DBD_CODE_W - DBD_VNO_W;
  localparam int NTAG = 1 << DBD_CODE_W;  // {VNO, request number}

  input wire clk;
  input wire [NV*DBD_QUOTA_W-1:0] cfg_vno_quota;
  input wire [NV-1:0] cfg_vno_en;
  input wire hdr_adm_valid;
  input wire [DBD_VNO_W-1:0] hdr_adm_vno;
  input wire hdr_adm_long;
  input wire dmp_end_valid;
  input wire [DBD_DESC_W-1:0] dmp_end_desc;
  input wire [DBD_END_W-1:0] dmp_end_code;
  input wire out_rel_valid;
  input wire [DBD_DESC_W-1:0] out_rel_desc;

  // RESET AND CONFIGURATION
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      assume (cfg_vno_quota == $past(cfg_vno_quota));
      assume (cfg_vno_en == $past(cfg_vno_en));
    end
  end

  // DUT
  // The admission, page and free logic of dbd_sch with its page table port. The end of
  // demapping and the release by out are free events, and the buffer port is idle.
  wire sch_adm_ready;
  wire sch_adm_valid;
  wire sch_adm_grant;
  wire [DBD_DESC_W-1:0] sch_adm_desc;
  wire sch_code_rel_valid;
  wire [DBD_CODE_W-1:0] sch_code_rel_id;
  wire [NV*DBD_QUOTA_W-1:0] sch_vno_pages;
  wire sch_evt_valid;
  wire [DBD_VNO_W-1:0] sch_evt_vno;
  wire [DBD_EVT_W-1:0] sch_evt_code;
  wire pt_wr_en;
  wire [SCH_PT_AW-1:0] pt_wr_addr;
  wire [DBD_PAGE_W-1:0] pt_wr_page;
  wire free_pt_req;
  wire [SCH_PT_AW-1:0] free_pt_addr;
  wire free_pt_gnt;
  wire [DBD_PAGE_W-1:0] pt_rd_page;
  wire [DBD_VNO_W-1:0] dmp_end_vno;
  reg [NTAG-1:0] tag_open;
  reg [SEQ_W-1:0] request_count[0:NV-1];

  // The code field of each request carries a tag {VNO, request number}, so the code
  // release names the codeword that leaves.
  wire [DBD_CODE_W-1:0] request_tag = {hdr_adm_vno, request_count[hdr_adm_vno]};
  wire [DBD_MC_W-1:0] hdr_adm_mc = {2'b10, hdr_adm_long, 8'd0, request_tag, 2'd0};

  dbd_sch_port u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .dmp_wr_req     (1'b0),
      .dmp_wr_desc    ({DBD_DESC_W{1'b0}}),
      .dmp_wr_word    ({DBD_CW_WORD_W{1'b0}}),
      .dmp_wr_data    ({DBD_WORD_W{1'b0}}),
      .sch_dmp_gnt    (),
      .dec_desc       ({DBD_DESC_W{1'b0}}),
      .ldpc_rd_req    (1'b0),
      .ldpc_rd_word   ({DBD_CW_WORD_W{1'b0}}),
      .sch_ldpc_rgnt  (),
      .sch_ldpc_rvalid(),
      .sch_ldpc_rdata (),
      .ldpc_wr_req    (1'b0),
      .ldpc_wr_word   ({DBD_CW_WORD_W{1'b0}}),
      .ldpc_wr_data   ({DBD_WORD_W{1'b0}}),
      .sch_ldpc_wgnt  (),
      .out_rd_req     (1'b0),
      .out_rd_page    ({DBD_PAGE_W{1'b0}}),
      .out_rd_word    ({DBD_CW_WORD_W{1'b0}}),
      .sch_out_gnt    (),
      .sch_out_rvalid (),
      .sch_out_rdata  (),
      .pt_wr_en       (pt_wr_en),
      .pt_wr_addr     (pt_wr_addr),
      .pt_wr_page     (pt_wr_page),
      .rec_pt_req     (1'b0),
      .rec_pt_addr    ({SCH_PT_AW{1'b0}}),
      .rec_pt_gnt     (),
      .free_pt_req    (free_pt_req),
      .free_pt_addr   (free_pt_addr),
      .free_pt_gnt    (free_pt_gnt),
      .pt_rd_page     (pt_rd_page)
  );

  dbd_sch_adm u_adm (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_vno_en        (cfg_vno_en),
      .cfg_vno_quota     (cfg_vno_quota),
      .hdr_adm_valid     (hdr_adm_valid),
      .sch_adm_ready     (sch_adm_ready),
      .hdr_adm_car       ({DBD_CAR_W{1'b0}}),
      .hdr_adm_vno       (hdr_adm_vno),
      .hdr_adm_slot      ({DBD_SLOT_W{1'b0}}),
      .hdr_adm_modcod    ({DBD_MODCOD_W{1'b0}}),
      .hdr_adm_mc        (hdr_adm_mc),
      .hdr_adm_dir       ({DBD_DIR_W{1'b0}}),
      .hdr_adm_timing    ({DBD_TIMING_W{1'b0}}),
      .hdr_adm_sfn       ({DBD_SFN_W{1'b0}}),
      .hdr_adm_sftime    ({DBD_TIME_W{1'b0}}),
      .hdr_adm_freq      ({DBD_FREQ_W{1'b0}}),
      .sch_adm_valid     (sch_adm_valid),
      .sch_adm_car       (),
      .sch_adm_grant     (sch_adm_grant),
      .sch_adm_desc      (sch_adm_desc),
      .meta_wr_en        (),
      .meta_wr_addr      (),
      .meta_wr_data      (),
      .pt_wr_en          (pt_wr_en),
      .pt_wr_addr        (pt_wr_addr),
      .pt_wr_page        (pt_wr_page),
      .dmp_end_desc      (dmp_end_desc),
      .dmp_end_vno       (dmp_end_vno),
      .dmp_end_valid     (dmp_end_valid),
      .dmp_end_code      (dmp_end_code),
      .done_flush_valid  (1'b0),
      .done_flush_desc   ({DBD_DESC_W{1'b0}}),
      .queue_flush_valid (1'b0),
      .queue_flush_desc  ({DBD_DESC_W{1'b0}}),
      .out_rel_valid     (out_rel_valid),
      .out_rel_desc      (out_rel_desc),
      .free_pt_req       (free_pt_req),
      .free_pt_addr      (free_pt_addr),
      .free_pt_gnt       (free_pt_gnt),
      .pt_rd_page        (pt_rd_page),
      .sch_evt_valid     (sch_evt_valid),
      .sch_evt_vno       (sch_evt_vno),
      .sch_evt_code      (sch_evt_code),
      .sch_code_rel_valid(sch_code_rel_valid),
      .sch_code_rel_id   (sch_code_rel_id),
      .sch_vno_idle      (),
      .sch_vno_pages     (sch_vno_pages)
  );

  // CODEWORDS SEEN AT THE PORTS
  // Per tag: open from the request to its code release, whether it was
  // demapped while enabled and so leaves as a record, whether out released that record, and
  // the drop it must be counted as otherwise.
  reg [NTAG-1:0] tag_long;
  reg [NTAG-1:0] tag_answered;
  reg [NTAG-1:0] tag_record;
  reg [NTAG-1:0] tag_released;
  reg [DBD_EVT_W-1:0] tag_drop[0:NTAG-1];
  reg [DBD_CODE_W-1:0] desc_tag[0:ND-1];
  reg [ND-1:0] with_dmp;
  reg [ND-1:0] with_out;  // demapped while enabled, so it leaves as a record
  reg [DBD_CODE_W-1:0] pending_tag;


  wire adm_take = hdr_adm_valid && sch_adm_ready;
  wire answer_grant = sch_adm_valid && sch_adm_grant;
  wire end_done = dmp_end_valid && (dmp_end_code == DBD_END_DONE);
  wire end_abort = dmp_end_valid && (dmp_end_code == DBD_END_ABORT);
  wire [ND-1:0] answer_bit = answer_grant ? (ND'(1) << sch_adm_desc) : {ND{1'b0}};
  wire [ND-1:0] dmp_live = with_dmp | answer_bit;

  wire [DBD_CODE_W-1:0] end_tag = answer_grant && (sch_adm_desc == dmp_end_desc) ? pending_tag :
                                   desc_tag[dmp_end_desc];
  wire [DBD_VNO_W-1:0] end_vno = end_tag[DBD_CODE_W-1-:DBD_VNO_W];
  wire [DBD_CODE_W-1:0] release_tag = sch_code_rel_id;
  wire [DBD_VNO_W-1:0] release_vno = release_tag[DBD_CODE_W-1-:DBD_VNO_W];
  wire [DBD_CODE_W-1:0] freed_tag = desc_tag[out_rel_desc];

  integer t;
  integer v;
  always @(posedge clk) begin
    if (!rst_n) begin
      tag_open <= {NTAG{1'b0}};
      tag_answered <= {NTAG{1'b0}};
      tag_record <= {NTAG{1'b0}};
      tag_released <= {NTAG{1'b0}};
      with_dmp <= {ND{1'b0}};
      with_out <= {ND{1'b0}};
      for (v = 0; v < NV; v = v + 1) request_count[v] <= {SEQ_W{1'b0}};
    end else begin
      if (adm_take) begin
        tag_open[request_tag] <= 1'b1;
        tag_answered[request_tag] <= 1'b0;
        tag_record[request_tag] <= 1'b0;
        tag_released[request_tag] <= 1'b0;
        tag_long[request_tag] <= hdr_adm_long;
        tag_drop[request_tag] <= DBD_EVT_QUOTA;
        request_count[hdr_adm_vno] <= request_count[hdr_adm_vno] + 1'b1;
      end
      if (sch_adm_valid) tag_answered[pending_tag] <= 1'b1;
      if (end_abort) tag_drop[end_tag] <= DBD_EVT_OVERRUN;
      if (end_done && !cfg_vno_en[end_vno]) tag_drop[end_tag] <= DBD_EVT_FLUSHED;
      if (end_done && cfg_vno_en[end_vno]) tag_record[end_tag] <= 1'b1;
      if (out_rel_valid) tag_released[freed_tag] <= 1'b1;
      if (sch_code_rel_valid) tag_open[release_tag] <= 1'b0;

      with_dmp <= dmp_live & ~((dmp_end_valid ? ND'(1) : {ND{1'b0}}) << dmp_end_desc);
      if (end_done && cfg_vno_en[end_vno]) with_out[dmp_end_desc] <= 1'b1;
      if (out_rel_valid) with_out[out_rel_desc] <= 1'b0;

    end
    if (adm_take) begin
      pending_tag  <= request_tag;
    end
    if (sch_adm_valid) begin
      desc_tag[sch_adm_desc] <= pending_tag;
    end
  end

  // ENVIRONMENT
  always @(posedge clk) begin
    if (!rst_n) assume (!hdr_adm_valid);
    if (rst_n && $past(rst_n) && $past(hdr_adm_valid && !sch_adm_ready)) begin
      assume (hdr_adm_valid);
      assume (hdr_adm_vno == $past(hdr_adm_vno));
      assume (hdr_adm_long == $past(hdr_adm_long));
    end

    // A request reuses a tag only after the codeword that had it has left.
    if (hdr_adm_valid) assume (!tag_open[request_tag]);

    // small quotas
    for (v = 0; v < NV; v = v + 1) begin
      assume (cfg_vno_quota[v*7+:7] <= QUEUE);
    end

    if (dmp_end_valid) begin
      assume (rst_n && (dmp_end_desc < ND) && dmp_live[dmp_end_desc]);
      assume ((dmp_end_code == DBD_END_DONE) || (dmp_end_code == DBD_END_ABORT));
    end
    if (out_rel_valid) assume (rst_n && (out_rel_desc < ND) && with_out[out_rel_desc]);
  end

  // PAGES HELD BY OPEN CODEWORDS
  reg [6:0] open_pages[0:NV-1];
  always @(*) begin
    for (v = 0; v < NV; v = v + 1) open_pages[v] = 7'd0;
    for (t = 0; t < NTAG; t = t + 1) begin
      if (tag_open[t]) begin
        open_pages[t>>SEQ_W] = open_pages[t>>SEQ_W] + (tag_long[t] ? 7'd4 : 7'd1);
      end
    end
  end

  // CHECKS
`ifndef REACH
  generate
    genvar gv;
    for (gv = 0; gv < NV; gv = gv + 1) begin : g_vno
      always @(posedge clk) begin
        if (rst_n) begin
          a_quota : assert (sch_vno_pages[gv*7+:7] <= cfg_vno_quota[gv*7+:7]);
          a_pages_open : assert (sch_vno_pages[gv*7+:7] <= open_pages[gv]);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n) begin
      // every codeword leaves once, as a released record or as a drop counted for its VNO
      a_evt_leaves : assert (!sch_evt_valid || sch_code_rel_valid);
      if (sch_code_rel_valid) begin
        a_leave_open : assert (tag_open[release_tag] && tag_answered[release_tag]);
        a_leave_record :
        assert (!tag_record[release_tag] || (tag_released[release_tag] && !sch_evt_valid));
        a_leave_drop :
        assert (tag_record[release_tag] ||
                (sch_evt_valid && (sch_evt_vno == release_vno) &&
                 (sch_evt_code == tag_drop[release_tag])));
      end
    end
  end


  // INDUCTION INVARIANTS
  // Every busy descriptor carries the tag of one open codeword and is in exactly one phase:
  // allocating, answered, with dmp, with out, pending or in the free engine. The page count
  // of a VNO is the sum of what its descriptors still hold, and the pages of its open
  // codewords are those of its descriptors, of the request in the check state and of the
  // code release on the port.
  localparam int CODE_MSB = DBD_CODE_W - 1;
  localparam int REQ_CODE_LSB = SCH_META_MC_LSB + DBD_MC_CODE_LSB;

  wire [SCH_ADM_W-1:0] adm_state = u_adm.adm_state;
  wire [DBD_DESC_W-1:0] req_desc = u_adm.req_desc;
  wire [DBD_VNO_W-1:0] req_vno = u_adm.req_vno;
  wire req_long = u_adm.req_long;
  wire [DBD_CODE_W-1:0] req_code = u_adm.meta_wr_data[REQ_CODE_LSB+:DBD_CODE_W];
  wire [ND-1:0] desc_busy = u_adm.desc_busy;
  wire [ND-1:0] desc_long = u_adm.desc_long;
  wire [ND-1:0] pend = u_adm.pend;
  wire [SCH_FREE_W-1:0] free_state = u_adm.free_state;
  wire [DBD_DESC_W-1:0] free_desc = u_adm.free_desc;
  wire [DBD_VNO_W-1:0] free_vno = u_adm.free_vno;
  wire [SCH_REASON_W-1:0] free_reason = u_adm.free_reason;
  wire [SCH_PIDX_W:0] free_pages = u_adm.free_pages;
  wire [SCH_PIDX_W:0] free_issued = u_adm.free_issued;
  wire free_clear = u_adm.free_clear;
  wire [DBD_DESC_W-1:0] desc_pick = u_adm.desc_pick;
  wire desc_any = u_adm.desc_any;
  wire [DBD_DESC_W-1:0] pend_pick = u_adm.pend_pick;
  wire pend_any = u_adm.pend_any;
  wire in_flight = (adm_state != SCH_ADM_IDLE) || sch_adm_valid;
  wire freeing = free_state != SCH_FREE_IDLE;

  function automatic [DBD_EVT_W-1:0] reason_evt(input [SCH_REASON_W-1:0] reason);
    case (reason)
      SCH_REASON_QUOTA: reason_evt = DBD_EVT_QUOTA;
      SCH_REASON_OVERRUN: reason_evt = DBD_EVT_OVERRUN;
      default: reason_evt = DBD_EVT_FLUSHED;
    endcase
  endfunction

  function automatic [2:0] need_of(input long);
    need_of = long ? 3'd4 : 3'd1;
  endfunction

  // per descriptor
  reg [DBD_CODE_W-1:0] code[0:ND-1];
  reg [DBD_VNO_W-1:0] vno_of[0:ND-1];
  reg [2:0] need[0:ND-1];
  reg [2:0] counted[0:ND-1];  // pages still in the count of its VNO
  reg [ND-1:0] in_alloc;
  reg [ND-1:0] in_answer;
  reg [ND-1:0] in_free;
  reg [ND-1:0] ending;
  reg [SCH_REASON_W-1:0] leave_reason[0:ND-1];
  reg [6:0] desc_pages[0:NV-1];
  reg [6:0] count_pages[0:NV-1];
  integer d;

  always @(*) begin
    for (v = 0; v < NV; v = v + 1) begin
      desc_pages[v]  = 7'd0;
      count_pages[v] = 7'd0;
    end
    for (d = 0; d < ND; d = d + 1) begin
      code[d] = u_adm.desc_code[d];
      vno_of[d] = u_adm.desc_vno[d];
      need[d] = need_of(desc_long[d]);
      in_alloc[d] = (adm_state == SCH_ADM_ALLOC) && (req_desc == d);
      in_answer[d] = sch_adm_valid && (sch_adm_desc == d);
      in_free[d] = freeing && (free_desc == d);
      ending[d] = pend[d] || in_free[d];
      leave_reason[d] = in_free[d] ? free_reason : u_adm.pend_reason[d];
      if (in_free[d]) counted[d] = free_pages - free_issued + {2'd0, free_clear};
      else if (pend[d] && (leave_reason[d] == SCH_REASON_QUOTA)) counted[d] = 3'd0;
      else counted[d] = need[d];
      if (desc_busy[d]) begin
        desc_pages[vno_of[d]]  = desc_pages[vno_of[d]] + {4'd0, need[d]};
        count_pages[vno_of[d]] = count_pages[vno_of[d]] + {4'd0, counted[d]};
      end
    end
  end

  generate
    genvar gd;
    genvar ge;
    for (gd = 0; gd < ND; gd = gd + 1) begin : g_desc
      wire [DBD_CODE_W-1:0] tag = code[gd];
      wire [5:0] phases = {in_alloc[gd], in_answer[gd] && sch_adm_grant, with_dmp[gd],
                           with_out[gd], pend[gd], in_free[gd]};
      wire phase_ok = (phases & (phases - 6'd1)) == 6'd0;
      always @(posedge clk) begin
        if (rst_n) begin
          i_phase :
          assert (desc_busy[gd] == (in_alloc[gd] || in_answer[gd] || with_dmp[gd] ||
                                    with_out[gd] || ending[gd]));
          i_phase_apart : assert (phase_ok);
          if (desc_busy[gd]) begin
            i_tag :
            assert (tag_open[tag] && (tag[CODE_MSB-:DBD_VNO_W] == vno_of[gd]) &&
                    (tag_long[tag] == desc_long[gd]));
            if (in_alloc[gd] || in_answer[gd]) begin
              i_tag_request : assert ((tag == pending_tag) && !tag_answered[tag]);
            end else begin
              i_tag_answered : assert (tag_answered[tag] && (desc_tag[gd] == tag));
            end
            i_tag_record :
            assert (tag_record[tag] ==
                    (with_out[gd] || (ending[gd] && (leave_reason[gd] == SCH_REASON_RELEASE))));
            i_tag_released :
            assert (tag_released[tag] == (ending[gd] && (leave_reason[gd] == SCH_REASON_RELEASE)));
            if (ending[gd] && (leave_reason[gd] != SCH_REASON_RELEASE)) begin
              i_tag_drop : assert (tag_drop[tag] == reason_evt(leave_reason[gd]));
            end
            if (adm_state == SCH_ADM_CHECK) i_tag_check : assert (tag != pending_tag);
            if (sch_code_rel_valid) i_tag_left : assert (tag != release_tag);
          end
          if (in_answer[gd] && !sch_adm_grant) begin
            i_deny : assert (pend[gd] && (leave_reason[gd] == SCH_REASON_QUOTA));
          end
        end
      end
      for (ge = gd + 1; ge < ND; ge = ge + 1) begin : g_pair
        always @(posedge clk) begin
          if (rst_n && desc_busy[gd] && desc_busy[ge]) i_tag_apart : assert (code[gd] != code[ge]);
        end
      end
    end

    for (gv = 0; gv < NV; gv = gv + 1) begin : g_count
      wire [6:0] check_pages = ((adm_state == SCH_ADM_CHECK) && (req_vno == gv)) ?
                               {4'd0, need_of(req_long)} : 7'd0;
      wire [6:0] release_pages = (sch_code_rel_valid && (release_vno == gv)) ?
                                 {4'd0, need_of(tag_long[release_tag])} : 7'd0;
      always @(posedge clk) begin
        if (rst_n) begin
          i_used : assert (sch_vno_pages[gv*7+:7] == count_pages[gv]);
          i_open_pages : assert (open_pages[gv] == desc_pages[gv] + check_pages + release_pages);
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst_n) begin
      // admission
      i_adm_state : assert (adm_state != 2'd3);
      i_adm_ready : assert ((adm_state == SCH_ADM_IDLE) || !sch_adm_ready);
      i_answer_idle : assert (!sch_adm_valid || (adm_state == SCH_ADM_IDLE));
      if (in_flight) begin
        i_request :
        assert (tag_open[pending_tag] && !tag_answered[pending_tag] && !tag_record[pending_tag] &&
                !tag_released[pending_tag] &&
                (tag_drop[pending_tag] == DBD_EVT_QUOTA) && (req_code == pending_tag) &&
                (req_vno == pending_tag[CODE_MSB-:DBD_VNO_W]) &&
                (req_long == tag_long[pending_tag]));
        if (sch_code_rel_valid) i_request_left : assert (pending_tag != release_tag);
      end
      if (adm_state == SCH_ADM_ALLOC) begin
        i_alloc : assert ((req_desc < ND) && (sch_adm_desc == req_desc) && desc_busy[req_desc]);
      end
      if (sch_adm_valid) i_answer : assert ((sch_adm_desc < ND) && desc_busy[sch_adm_desc]);
      i_desc_pick :
      assert ((desc_pick < ND) && (desc_any == !(&desc_busy)) &&
              (!desc_any || !desc_busy[desc_pick]));
      i_pend_pick :
      assert ((pend_pick < ND) && (pend_any == (|pend)) && (!pend_any || pend[pend_pick]));

      // free engine
      i_free_state : assert (free_state != 2'd3);
      if (freeing) begin
        i_free :
        assert ((free_desc < ND) && desc_busy[free_desc] && (free_vno == vno_of[free_desc]) &&
                (free_pages == ((free_reason == SCH_REASON_QUOTA) ? 3'd0 : need[free_desc])) &&
                (free_issued <= free_pages));
      end
      if (free_state == SCH_FREE_END) i_free_end : assert (free_issued == free_pages);
      if (free_clear) begin
        i_free_clear : assert ((free_state == SCH_FREE_PAGES) && (free_issued != 3'd0));
      end
    end
  end
`endif

  // REACH
  reg [2:0] releases[0:NV-1];
  always @(posedge clk) begin
    if (!rst_n) begin
      for (v = 0; v < NV; v = v + 1) releases[v] <= 3'd0;
    end else if (sch_code_rel_valid && tag_record[release_tag]) begin
      releases[release_vno] <= releases[release_vno] + 3'd1;
    end
  end

  // The reach task expects this check to fail, which shows a trace in which a codeword
  // leaves as a released record, so the assumptions of the leave task do not rule it out.
  wire record_left = (releases[0] != 3'd0) || (releases[1] != 3'd0);

`ifdef REACH
  always @(posedge clk) begin
    if (rst_n) r_record_left : assert (!record_left);
  end
`endif

endmodule
