// Admission, page and descriptor ownership, and the free engine.
module dbd_sch_adm (
    clk,
    rst_n,
    cfg_vno_en,
    cfg_vno_quota,
    hdr_adm_valid,
    sch_adm_ready,
    hdr_adm_car,
    hdr_adm_vno,
    hdr_adm_slot,
    hdr_adm_modcod,
    hdr_adm_mc,
    hdr_adm_dir,
    hdr_adm_timing,
    hdr_adm_sfn,
    hdr_adm_sftime,
    hdr_adm_freq,
    sch_adm_valid,
    sch_adm_car,
    sch_adm_grant,
    sch_adm_desc,
    meta_wr_en,
    meta_wr_addr,
    meta_wr_data,
    pt_wr_en,
    pt_wr_addr,
    pt_wr_page,
    dmp_end_desc,
    dmp_end_vno,
    dmp_end_valid,
    dmp_end_code,
    done_flush_valid,
    done_flush_desc,
    queue_flush_valid,
    queue_flush_desc,
    out_rel_valid,
    out_rel_desc,
    free_pt_req,
    free_pt_addr,
    free_pt_gnt,
    pt_rd_page,
    sch_evt_valid,
    sch_evt_vno,
    sch_evt_code,
    sch_code_rel_valid,
    sch_code_rel_id,
    sch_vno_idle,
    sch_vno_pages
);

  `include "dbd_defs.vh"
  `include "dbd_sch_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [DBD_NVNO-1:0] cfg_vno_en;
  input wire [DBD_NVNO*DBD_QUOTA_W-1:0] cfg_vno_quota;
  // admission request and answer
  input wire hdr_adm_valid;
  output reg sch_adm_ready;
  input wire [DBD_CAR_W-1:0] hdr_adm_car;
  input wire [DBD_VNO_W-1:0] hdr_adm_vno;
  input wire [DBD_SLOT_W-1:0] hdr_adm_slot;
  input wire [DBD_MODCOD_W-1:0] hdr_adm_modcod;
  input wire [DBD_MC_W-1:0] hdr_adm_mc;
  input wire [DBD_DIR_W-1:0] hdr_adm_dir;
  input wire [DBD_TIMING_W-1:0] hdr_adm_timing;
  input wire [DBD_SFN_W-1:0] hdr_adm_sfn;
  input wire [DBD_TIME_W-1:0] hdr_adm_sftime;
  input wire [DBD_FREQ_W-1:0] hdr_adm_freq;
  output reg sch_adm_valid;
  output reg [DBD_CAR_W-1:0] sch_adm_car;
  output reg sch_adm_grant;
  output reg [DBD_DESC_W-1:0] sch_adm_desc;
  // descriptor metadata and page list writes
  output reg meta_wr_en;
  output reg [DBD_DESC_W-1:0] meta_wr_addr;
  output reg [SCH_META_W-1:0] meta_wr_data;
  output wire pt_wr_en;
  output wire [SCH_PT_AW-1:0] pt_wr_addr;
  output wire [DBD_PAGE_W-1:0] pt_wr_page;
  // descriptor lookups
  input wire [DBD_DESC_W-1:0] dmp_end_desc;
  output wire [DBD_VNO_W-1:0] dmp_end_vno;
  // ends of codewords
  input wire dmp_end_valid;
  input wire [DBD_END_W-1:0] dmp_end_code;
  input wire done_flush_valid;
  input wire [DBD_DESC_W-1:0] done_flush_desc;
  input wire queue_flush_valid;
  input wire [DBD_DESC_W-1:0] queue_flush_desc;
  input wire out_rel_valid;
  input wire [DBD_DESC_W-1:0] out_rel_desc;
  // page table reads of the free engine
  output wire free_pt_req;
  output wire [SCH_PT_AW-1:0] free_pt_addr;
  input wire free_pt_gnt;
  input wire [DBD_PAGE_W-1:0] pt_rd_page;
  // events and state
  output reg sch_evt_valid;
  output reg [DBD_VNO_W-1:0] sch_evt_vno;
  output reg [DBD_EVT_W-1:0] sch_evt_code;
  output reg sch_code_rel_valid;
  output reg [DBD_CODE_W-1:0] sch_code_rel_id;
  output wire [DBD_NVNO-1:0] sch_vno_idle;
  output wire [DBD_NVNO*DBD_QUOTA_W-1:0] sch_vno_pages;

  integer                    i;

  // OWNERSHIP STATE
  reg     [   DBD_NPAGE-1:0] page_used;
  reg     [  SCH_USED_W-1:0] free_count;  // free pages not yet reserved
  reg     [  SCH_USED_W-1:0] used                                       [ 0:DBD_NVNO-1];
  reg     [   SCH_NDESC-1:0] desc_busy;
  reg     [   DBD_VNO_W-1:0] desc_vno                                   [0:SCH_NDESC-1];
  reg     [   SCH_NDESC-1:0] desc_long;
  reg     [  DBD_CODE_W-1:0] desc_code                                  [0:SCH_NDESC-1];
  reg     [   SCH_NDESC-1:0] pend;
  reg     [SCH_REASON_W-1:0] pend_reason                                [0:SCH_NDESC-1];

  // DESCRIPTOR ENTRY
  function automatic [SCH_DESC_IW-1:0] desc_entry;
    input [DBD_DESC_W-1:0] desc;
    begin
      desc_entry = desc[SCH_DESC_IW-1:0];
      if (SCH_DESC_GUARD && ({1'b0, desc} >= SCH_DESC_COUNT)) desc_entry = {SCH_DESC_IW{1'b0}};
    end
  endfunction

  wire [SCH_DESC_IW-1:0] end_entry = desc_entry(dmp_end_desc);
  wire [SCH_DESC_IW-1:0] done_entry = desc_entry(done_flush_desc);
  wire [SCH_DESC_IW-1:0] queue_entry = desc_entry(queue_flush_desc);
  wire [SCH_DESC_IW-1:0] rel_entry = desc_entry(out_rel_desc);

  assign dmp_end_vno = desc_vno[end_entry];

  genvar gv;
  generate
    for (gv = 0; gv < DBD_NVNO; gv = gv + 1) begin : g_vno_out
      assign sch_vno_idle[gv] = (used[gv] == {SCH_USED_W{1'b0}});
      assign sch_vno_pages[gv*DBD_QUOTA_W+:DBD_QUOTA_W] = used[gv];
    end
  endgenerate

  // LOWEST SET BIT
  // A balanced tree of two-way picks, SCH_SEARCH_W levels deep, where the lower half wins
  // whenever it has a set bit. Node n of a level is rewritten from nodes 2n and 2n+1 of the
  // level below, which are always read before they are overwritten.
  function automatic [SCH_SEARCH_W:0] lowest_set;
    input [SCH_SEARCH_N-1:0] bits;
    reg [SCH_SEARCH_N-1:0] any;
    reg [SCH_SEARCH_W-1:0] pick[0:SCH_SEARCH_N-1];
    integer level;
    integer node;
    begin
      any = bits;
      for (node = 0; node < SCH_SEARCH_N; node = node + 1) begin
        pick[node] = {SCH_SEARCH_W{1'b0}};
      end
      for (level = 0; level < SCH_SEARCH_W; level = level + 1) begin
        for (node = 0; node < (SCH_SEARCH_N >> (level + 1)); node = node + 1) begin
          if (any[2*node]) begin
            pick[node] = pick[2*node];
          end else begin
            pick[node] = pick[2*node+1] | ({{(SCH_SEARCH_W - 1) {1'b0}}, 1'b1} << level);
          end
          any[node] = any[2*node] || any[2*node+1];
        end
      end
      lowest_set = {any[0], pick[0]};
    end
  endfunction

  // LOWEST FREE PAGE AND DESCRIPTOR
  // Each pick is searched on the next state of its bitmap and registered, so it always names
  // the lowest free entry of the bitmap in its own clock without a search on the way to use.
  reg  [DBD_PAGE_W-1:0] page_pick;
  reg  [DBD_DESC_W-1:0] desc_pick;
  reg                   desc_any;
  wire [ DBD_NPAGE-1:0] page_used_next;
  wire [ SCH_NDESC-1:0] desc_busy_next;
  wire [DBD_PAGE_W-1:0] page_pick_next;
  wire [DBD_DESC_W-1:0] desc_pick_next;
  wire                  desc_any_next;

  wire                  page_any_next;

  assign {page_any_next, page_pick_next} = lowest_set(
      {{(SCH_SEARCH_N - DBD_NPAGE) {1'b0}}, ~page_used_next}
  );
  // Descriptor bitmaps are zero-extended to the search width, which stays at full size in a
  // layout run with fewer descriptors because the page search needs it.
  reg [SCH_SEARCH_N-1:0] desc_free_bits;

  always @(*) begin
    desc_free_bits = {SCH_SEARCH_N{1'b0}};
    desc_free_bits[SCH_NDESC-1:0] = ~desc_busy_next;
  end

  assign {desc_any_next, desc_pick_next} = lowest_set(desc_free_bits);

  wire [SCH_DESC_IW-1:0] pick_entry = desc_entry(desc_pick);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_pick <= {DBD_PAGE_W{1'b0}};
      desc_pick <= {DBD_DESC_W{1'b0}};
      desc_any  <= 1'b1;
    end else begin
      page_pick <= page_pick_next;
      desc_pick <= desc_pick_next;
      desc_any  <= desc_any_next;
    end
  end

  // ADMISSION REQUEST
  reg [SCH_ADM_W-1:0] adm_state;
  reg [DBD_VNO_W-1:0] req_vno;
  reg req_long;
  reg [DBD_DESC_W-1:0] req_desc;
  reg [SCH_PIDX_W-1:0] alloc_index;
  reg [SCH_USED_W:0] grant_after;  // used(v) + need of the grant
  reg req_cut;  // grant withdrawn, to be decided again as a refusal

  wire [SCH_USED_W:0] req_need = req_long ? SCH_LONG_PAGES[SCH_USED_W:0] : 1;
  wire [SCH_USED_W:0] req_after = {1'b0, used[req_vno]} + req_need;
  localparam [31:0] QUOTA_STEP = DBD_QUOTA_W;  // unsigned for the index product
  wire [31:0] req_index = {{(32 - DBD_VNO_W) {1'b0}}, req_vno};
  wire [DBD_QUOTA_W-1:0] req_quota = cfg_vno_quota[req_index*QUOTA_STEP+:DBD_QUOTA_W];
  wire req_fits = (req_after <= {1'b0, req_quota}) && ({1'b0, free_count} >= req_need);
  wire req_grant = cfg_vno_en[req_vno] && req_fits && !req_cut;

  wire [SCH_DESC_IW-1:0] req_entry = desc_entry(req_desc);

  wire adm_take = hdr_adm_valid && sch_adm_ready;
  wire adm_decide = (adm_state == SCH_ADM_CHECK) && desc_any;
  wire adm_granted = adm_decide && req_grant;
  wire adm_denied = adm_decide && !req_grant;
  wire alloc_step = (adm_state == SCH_ADM_ALLOC);

  // A quota written in the decision clock reaches the port one clock later. The grant is checked
  // against it in the first allocation clock and withdrawn before a page is taken, so the
  // decision follows the smaller of the two quotas.
  wire alloc_cut = alloc_step && (alloc_index == {SCH_PIDX_W{1'b0}}) &&
                   (grant_after > {1'b0, req_quota});
  wire alloc_take = alloc_step && !alloc_cut;
  wire alloc_last = alloc_take && (!req_long || (alloc_index == SCH_LONG_PAGES[SCH_PIDX_W-1:0] - 1'b1));

  // The page list entry is written in the clock the page is taken, so a dmp write granted in
  // the clock of the answer already finds it.
  assign pt_wr_en   = alloc_take;
  assign pt_wr_addr = {req_entry, alloc_index};
  assign pt_wr_page = page_pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_state     <= SCH_ADM_IDLE;
      sch_adm_ready <= 1'b0;
      sch_adm_valid <= 1'b0;
      sch_adm_grant <= 1'b0;
      meta_wr_en    <= 1'b0;
      alloc_index   <= {SCH_PIDX_W{1'b0}};
      req_cut       <= 1'b0;
    end else begin
      sch_adm_valid <= 1'b0;
      meta_wr_en    <= 1'b0;
      case (adm_state)
        SCH_ADM_IDLE: begin
          sch_adm_ready <= 1'b1;
          if (adm_take) begin
            sch_adm_ready <= 1'b0;
            adm_state     <= SCH_ADM_CHECK;
          end
        end
        SCH_ADM_CHECK: begin
          if (desc_any) begin
            meta_wr_en  <= 1'b1;
            alloc_index <= {SCH_PIDX_W{1'b0}};
            req_cut     <= 1'b0;
            if (req_grant) begin
              adm_state <= SCH_ADM_ALLOC;
            end else begin
              sch_adm_valid <= 1'b1;
              sch_adm_grant <= 1'b0;
              sch_adm_ready <= 1'b1;
              adm_state     <= SCH_ADM_IDLE;
            end
          end
        end
        SCH_ADM_ALLOC: begin
          if (alloc_cut) begin
            req_cut   <= 1'b1;
            adm_state <= SCH_ADM_CHECK;
          end else begin
            alloc_index <= alloc_index + 1'b1;
            if (alloc_last) begin
              sch_adm_valid <= 1'b1;
              sch_adm_grant <= 1'b1;
              sch_adm_ready <= 1'b1;
              adm_state     <= SCH_ADM_IDLE;
            end
          end
        end
        default: adm_state <= SCH_ADM_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (adm_take) begin
      req_vno                                         <= hdr_adm_vno;
      req_long                                        <= hdr_adm_mc[DBD_MC_LONG_BIT];
      sch_adm_car                                     <= hdr_adm_car;
      meta_wr_data[SCH_META_CAR_LSB+:DBD_CAR_W]       <= hdr_adm_car;
      meta_wr_data[SCH_META_SLOT_LSB+:DBD_SLOT_W]     <= hdr_adm_slot;
      meta_wr_data[SCH_META_MODCOD_LSB+:DBD_MODCOD_W] <= hdr_adm_modcod;
      meta_wr_data[SCH_META_MC_LSB+:DBD_MC_W]         <= hdr_adm_mc;
      meta_wr_data[SCH_META_DIR_LSB+:DBD_DIR_W]       <= hdr_adm_dir;
      meta_wr_data[SCH_META_TIMING_LSB+:DBD_TIMING_W] <= hdr_adm_timing;
      meta_wr_data[SCH_META_SFN_LSB+:DBD_SFN_W]       <= hdr_adm_sfn;
      meta_wr_data[SCH_META_SFTIME_LSB+:DBD_TIME_W]   <= hdr_adm_sftime;
      meta_wr_data[SCH_META_FREQ_LSB+:DBD_FREQ_W]     <= hdr_adm_freq;
    end
    if (adm_decide) begin
      req_desc     <= desc_pick;
      grant_after  <= req_after;
      sch_adm_desc <= desc_pick;
      meta_wr_addr <= desc_pick;
    end
  end

  // FREE ENGINE
  reg  [  SCH_FREE_W-1:0] free_state;
  reg  [  DBD_DESC_W-1:0] free_desc;
  reg  [   DBD_VNO_W-1:0] free_vno;
  reg  [SCH_REASON_W-1:0] free_reason;
  reg  [    SCH_PIDX_W:0] free_pages;
  reg  [    SCH_PIDX_W:0] free_issued;
  reg                     free_clear;  // page table data of a freed page this clock
  reg  [  DBD_DESC_W-1:0] pend_pick;
  reg                     pend_any;
  wire [   SCH_NDESC-1:0] pend_next;
  wire [  DBD_DESC_W-1:0] pend_pick_next;
  wire                    pend_any_next;

  reg  [SCH_SEARCH_N-1:0] pend_bits;

  always @(*) begin
    pend_bits = {SCH_SEARCH_N{1'b0}};
    pend_bits[SCH_NDESC-1:0] = pend_next;
  end

  assign {pend_any_next, pend_pick_next} = lowest_set(pend_bits);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_pick <= {DBD_DESC_W{1'b0}};
      pend_any  <= 1'b0;
    end else begin
      pend_pick <= pend_pick_next;
      pend_any  <= pend_any_next;
    end
  end

  wire [SCH_DESC_IW-1:0] pend_entry = desc_entry(pend_pick);
  wire [SCH_DESC_IW-1:0] free_entry = desc_entry(free_desc);

  wire free_start = (free_state == SCH_FREE_IDLE) && pend_any;
  wire [SCH_REASON_W-1:0] start_reason = pend_reason[pend_entry];
  wire [SCH_PIDX_W:0] start_pages = (start_reason == SCH_REASON_QUOTA) ? 0 :
                                    desc_long[pend_entry] ? SCH_LONG_PAGES[SCH_PIDX_W:0] : 1;

  assign free_pt_req  = (free_state == SCH_FREE_PAGES) && (free_issued != free_pages);
  assign free_pt_addr = {free_entry, free_issued[SCH_PIDX_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_state         <= SCH_FREE_IDLE;
      free_issued        <= {(SCH_PIDX_W + 1) {1'b0}};
      free_pages         <= {(SCH_PIDX_W + 1) {1'b0}};
      free_clear         <= 1'b0;
      sch_evt_valid      <= 1'b0;
      sch_code_rel_valid <= 1'b0;
    end else begin
      free_clear         <= free_pt_req && free_pt_gnt;
      sch_evt_valid      <= 1'b0;
      sch_code_rel_valid <= 1'b0;
      case (free_state)
        SCH_FREE_IDLE: begin
          if (pend_any) begin
            free_issued <= {(SCH_PIDX_W + 1) {1'b0}};
            free_pages  <= start_pages;
            free_state  <= (start_pages == 0) ? SCH_FREE_END : SCH_FREE_PAGES;
          end
        end
        SCH_FREE_PAGES: begin
          if (free_pt_req && free_pt_gnt) begin
            free_issued <= free_issued + 1'b1;
          end
          if (free_issued == free_pages) begin
            free_state <= SCH_FREE_END;
          end
        end
        SCH_FREE_END: begin
          sch_evt_valid      <= (free_reason != SCH_REASON_RELEASE);
          sch_code_rel_valid <= 1'b1;
          free_state         <= SCH_FREE_IDLE;
        end
        default: free_state <= SCH_FREE_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (free_start) begin
      free_desc   <= pend_pick;
      free_vno    <= desc_vno[pend_entry];
      free_reason <= start_reason;
    end
    if (free_state == SCH_FREE_END) begin
      sch_evt_vno     <= free_vno;
      sch_code_rel_id <= desc_code[free_entry];
      case (free_reason)
        SCH_REASON_QUOTA:   sch_evt_code <= DBD_EVT_QUOTA;
        SCH_REASON_OVERRUN: sch_evt_code <= DBD_EVT_OVERRUN;
        default:            sch_evt_code <= DBD_EVT_FLUSHED;
      endcase
    end
  end

  // PENDING ENDS
  wire end_abort = dmp_end_valid && (dmp_end_code == DBD_END_ABORT);
  wire end_flush = dmp_end_valid && (dmp_end_code == DBD_END_DONE) && !cfg_vno_en[dmp_end_vno];

  wire [SCH_NDESC-1:0] desc_one = {{(SCH_NDESC - 1) {1'b0}}, 1'b1};
  wire [SCH_NDESC-1:0] pend_clear = free_start ? (desc_one << pend_entry) : {SCH_NDESC{1'b0}};
  wire [SCH_NDESC-1:0] pend_set =
      (adm_denied ? (desc_one << pick_entry) : {SCH_NDESC{1'b0}}) |
      ((end_abort || end_flush) ? (desc_one << end_entry) : {SCH_NDESC{1'b0}}) |
      (done_flush_valid ? (desc_one << done_entry) : {SCH_NDESC{1'b0}}) |
      (queue_flush_valid ? (desc_one << queue_entry) : {SCH_NDESC{1'b0}}) |
      (out_rel_valid ? (desc_one << rel_entry) : {SCH_NDESC{1'b0}});

  assign pend_next = (pend & ~pend_clear) | pend_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend <= {SCH_NDESC{1'b0}};
    end else begin
      pend <= pend_next;
    end
  end

  always @(posedge clk) begin
    if (adm_denied) pend_reason[pick_entry] <= SCH_REASON_QUOTA;
    if (end_abort) pend_reason[end_entry] <= SCH_REASON_OVERRUN;
    if (end_flush) pend_reason[end_entry] <= SCH_REASON_FLUSHED;
    if (done_flush_valid) pend_reason[done_entry] <= SCH_REASON_FLUSHED;
    if (queue_flush_valid) pend_reason[queue_entry] <= SCH_REASON_FLUSHED;
    if (out_rel_valid) pend_reason[rel_entry] <= SCH_REASON_RELEASE;
  end

  // DESCRIPTORS
  // The descriptor of a withdrawn grant goes straight back, because the refusal that follows
  // takes a descriptor of its own.
  wire [SCH_NDESC-1:0] desc_release =
      ((free_state == SCH_FREE_END) ? (desc_one << free_entry) : {SCH_NDESC{1'b0}}) |
      (alloc_cut ? (desc_one << req_entry) : {SCH_NDESC{1'b0}});
  wire [SCH_NDESC-1:0] desc_take = adm_decide ? (desc_one << pick_entry) : {SCH_NDESC{1'b0}};

  assign desc_busy_next = (desc_busy & ~desc_release) | desc_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_busy <= {SCH_NDESC{1'b0}};
    end else begin
      desc_busy <= desc_busy_next;
    end
  end

  always @(posedge clk) begin
    if (adm_decide) begin
      desc_vno[pick_entry]  <= req_vno;
      desc_long[pick_entry] <= req_long;
      desc_code[pick_entry] <= meta_wr_data[SCH_META_MC_LSB+DBD_MC_CODE_LSB+:DBD_CODE_W];
    end
  end

  // PAGES AND COUNTS
  wire [SCH_USED_W-1:0] grant_need = req_need[SCH_USED_W-1:0];
  wire [ DBD_NPAGE-1:0] page_one = {{(DBD_NPAGE - 1) {1'b0}}, 1'b1};
  wire [ DBD_NPAGE-1:0] page_take = alloc_take ? (page_one << page_pick) : {DBD_NPAGE{1'b0}};
  wire [ DBD_NPAGE-1:0] page_clear = free_clear ? (page_one << pt_rd_page) : {DBD_NPAGE{1'b0}};

  assign page_used_next = (page_used | page_take) & ~page_clear;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      page_used  <= {DBD_NPAGE{1'b0}};
      free_count <= DBD_NPAGE[SCH_USED_W-1:0];
      for (i = 0; i < DBD_NVNO; i = i + 1) used[i] <= {SCH_USED_W{1'b0}};
    end else begin
      page_used <= page_used_next;
      free_count <= free_count - (adm_granted ? grant_need : {SCH_USED_W{1'b0}}) +
                    (alloc_cut ? grant_need : {SCH_USED_W{1'b0}}) +
                    {{(SCH_USED_W - 1) {1'b0}}, free_clear};
      for (i = 0; i < DBD_NVNO; i = i + 1) begin
        used[i] <= used[i] +
                   ((adm_granted && (req_vno == i[DBD_VNO_W-1:0])) ? grant_need : {SCH_USED_W{1'b0}}) -
                   ((alloc_cut && (req_vno == i[DBD_VNO_W-1:0])) ? grant_need : {SCH_USED_W{1'b0}}) -
                   {{(SCH_USED_W - 1) {1'b0}}, free_clear && (free_vno == i[DBD_VNO_W-1:0])};
      end
    end
  end

endmodule
