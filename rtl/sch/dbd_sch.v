// Scheduler: LLR buffer, admission, page accounting and decoder dispatch.
module dbd_sch (
    clk,
    rst_n,
    cfg_vno_en,
    cfg_vno_quota,
    cfg_vno_quantum,
    cfg_vno_icap,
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
    dmp_wr_req,
    sch_dmp_gnt,
    dmp_wr_desc,
    dmp_wr_word,
    dmp_wr_data,
    dmp_end_valid,
    dmp_end_desc,
    dmp_end_code,
    dmp_end_esno,
    ldpc_rd_req,
    sch_ldpc_rgnt,
    ldpc_rd_word,
    sch_ldpc_rvalid,
    sch_ldpc_rdata,
    ldpc_wr_req,
    sch_ldpc_wgnt,
    ldpc_wr_word,
    ldpc_wr_data,
    sch_dec_valid,
    ldpc_dec_ready,
    sch_dec_desc,
    sch_dec_dir,
    sch_dec_icap,
    ldpc_done_valid,
    ldpc_done_desc,
    ldpc_done_iters,
    ldpc_done_clocks,
    ldpc_done_synd_ok,
    ldpc_done_crc_ok,
    sch_code_rel_valid,
    sch_code_rel_id,
    out_ring_avail,
    sch_resv_valid,
    sch_resv_vno,
    sch_unresv_valid,
    sch_unresv_vno,
    sch_rec_valid,
    out_rec_ready,
    sch_rec_desc,
    sch_rec_page,
    sch_rec_vno,
    sch_rec_car,
    sch_rec_sfn,
    sch_rec_slot,
    sch_rec_modcod,
    sch_rec_mod,
    sch_rec_code,
    sch_rec_long,
    sch_rec_sftime,
    sch_rec_esno,
    sch_rec_timing,
    sch_rec_freq,
    sch_rec_iters,
    sch_rec_synd_ok,
    sch_rec_crc_ok,
    sch_rec_clocks,
    sch_rec_bytes,
    out_rel_valid,
    out_rel_desc,
    out_rel_err,
    out_rd_req,
    sch_out_gnt,
    out_rd_page,
    out_rd_word,
    sch_out_rvalid,
    sch_out_rdata,
    sch_vno_idle,
    sch_vno_pages,
    sch_evt_valid,
    sch_evt_vno,
    sch_evt_code,
    sch_dstat_valid,
    sch_dstat_vno,
    sch_dstat_clocks,
    sch_dstat_iters
);

  `include "dbd_defs.vh"
  `include "dbd_sch_defs.vh"

  input wire clk;
  input wire rst_n;
  // configuration
  input wire [DBD_NVNO-1:0] cfg_vno_en;
  input wire [DBD_NVNO*DBD_QUOTA_W-1:0] cfg_vno_quota;
  input wire [DBD_NVNO*DBD_QUANTUM_W-1:0] cfg_vno_quantum;
  input wire [DBD_NVNO*DBD_ITER_W-1:0] cfg_vno_icap;
  // admission
  input wire hdr_adm_valid;
  output wire sch_adm_ready;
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
  output wire sch_adm_valid;
  output wire [DBD_CAR_W-1:0] sch_adm_car;
  output wire sch_adm_grant;
  output wire [DBD_DESC_W-1:0] sch_adm_desc;
  // demapper
  input wire dmp_wr_req;
  output wire sch_dmp_gnt;
  input wire [DBD_DESC_W-1:0] dmp_wr_desc;
  input wire [DBD_CW_WORD_W-1:0] dmp_wr_word;
  input wire [DBD_WORD_W-1:0] dmp_wr_data;
  input wire dmp_end_valid;
  input wire [DBD_DESC_W-1:0] dmp_end_desc;
  input wire [DBD_END_W-1:0] dmp_end_code;
  input wire [DBD_ESNO_W-1:0] dmp_end_esno;
  // decoder
  input wire ldpc_rd_req;
  output wire sch_ldpc_rgnt;
  input wire [DBD_CW_WORD_W-1:0] ldpc_rd_word;
  output wire sch_ldpc_rvalid;
  output wire [DBD_WORD_W-1:0] sch_ldpc_rdata;
  input wire ldpc_wr_req;
  output wire sch_ldpc_wgnt;
  input wire [DBD_CW_WORD_W-1:0] ldpc_wr_word;
  input wire [DBD_WORD_W-1:0] ldpc_wr_data;
  output wire sch_dec_valid;
  input wire ldpc_dec_ready;
  output wire [DBD_DESC_W-1:0] sch_dec_desc;
  output wire [DBD_DIR_W-1:0] sch_dec_dir;
  output wire [DBD_ITER_W-1:0] sch_dec_icap;
  input wire ldpc_done_valid;
  input wire [DBD_DESC_W-1:0] ldpc_done_desc;
  input wire [DBD_ITER_W-1:0] ldpc_done_iters;
  input wire [DBD_DCLK_W-1:0] ldpc_done_clocks;
  input wire ldpc_done_synd_ok;
  input wire ldpc_done_crc_ok;
  output wire sch_code_rel_valid;
  output wire [DBD_CODE_W-1:0] sch_code_rel_id;
  // output unit
  input wire [DBD_NVNO-1:0] out_ring_avail;
  output wire sch_resv_valid;
  output wire [DBD_VNO_W-1:0] sch_resv_vno;
  output wire sch_unresv_valid;
  output wire [DBD_VNO_W-1:0] sch_unresv_vno;
  output wire sch_rec_valid;
  input wire out_rec_ready;
  output wire [DBD_DESC_W-1:0] sch_rec_desc;
  output wire [DBD_PAGE_W-1:0] sch_rec_page;
  output wire [DBD_VNO_W-1:0] sch_rec_vno;
  output wire [DBD_CAR_W-1:0] sch_rec_car;
  output wire [DBD_SFN_W-1:0] sch_rec_sfn;
  output wire [DBD_SLOT_W-1:0] sch_rec_slot;
  output wire [DBD_MODCOD_W-1:0] sch_rec_modcod;
  output wire [1:0] sch_rec_mod;
  output wire [DBD_CODE_W-1:0] sch_rec_code;
  output wire sch_rec_long;
  output wire [DBD_TIME_W-1:0] sch_rec_sftime;
  output wire [DBD_ESNO_W-1:0] sch_rec_esno;
  output wire [DBD_TIMING_W-1:0] sch_rec_timing;
  output wire [DBD_FREQ_W-1:0] sch_rec_freq;
  output wire [DBD_ITER_W-1:0] sch_rec_iters;
  output wire sch_rec_synd_ok;
  output wire sch_rec_crc_ok;
  output wire [DBD_DCLK_W-1:0] sch_rec_clocks;
  output wire [15:0] sch_rec_bytes;
  input wire out_rel_valid;
  input wire [DBD_DESC_W-1:0] out_rel_desc;
  input wire out_rel_err;
  input wire out_rd_req;
  output wire sch_out_gnt;
  input wire [DBD_PAGE_W-1:0] out_rd_page;
  input wire [DBD_CW_WORD_W-1:0] out_rd_word;
  output wire sch_out_rvalid;
  output wire [DBD_WORD_W-1:0] sch_out_rdata;
  output wire [DBD_NVNO-1:0] sch_vno_idle;
  output wire [DBD_NVNO*DBD_QUOTA_W-1:0] sch_vno_pages;
  // statistics
  output wire sch_evt_valid;
  output wire [DBD_VNO_W-1:0] sch_evt_vno;
  output wire [DBD_EVT_W-1:0] sch_evt_code;
  output wire sch_dstat_valid;
  output wire [DBD_VNO_W-1:0] sch_dstat_vno;
  output wire [DBD_DCLK_W-1:0] sch_dstat_clocks;
  output wire [DBD_ITER_W-1:0] sch_dstat_iters;

  // INTERNAL BUSES
  wire meta_wr_en;
  wire [DBD_DESC_W-1:0] meta_wr_addr;
  wire [SCH_META_W-1:0] meta_wr_data;
  wire pt_wr_en;
  wire [SCH_PT_AW-1:0] pt_wr_addr;
  wire [DBD_PAGE_W-1:0] pt_wr_page;
  wire rec_pt_req;
  wire [SCH_PT_AW-1:0] rec_pt_addr;
  wire rec_pt_gnt;
  wire free_pt_req;
  wire [SCH_PT_AW-1:0] free_pt_addr;
  wire free_pt_gnt;
  wire [DBD_PAGE_W-1:0] pt_rd_page;
  wire [DBD_VNO_W-1:0] dmp_end_vno;
  wire done_flush_valid;
  wire [DBD_DESC_W-1:0] done_flush_desc;
  wire queue_flush_valid;
  wire [DBD_DESC_W-1:0] queue_flush_desc;
  wire pop_valid;
  wire [DBD_VNO_W-1:0] pop_vno;
  wire [DBD_NVNO*DBD_DESC_W-1:0] fifo_head;
  wire [DBD_NVNO-1:0] fifo_nonempty;

  // A codeword that finishes demapping joins its FIFO only while its VNO is enabled.
  wire push_valid = dmp_end_valid && (dmp_end_code == DBD_END_DONE) && cfg_vno_en[dmp_end_vno];

  // BUFFER PORT
  dbd_sch_port u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .dmp_wr_req     (dmp_wr_req),
      .dmp_wr_desc    (dmp_wr_desc),
      .dmp_wr_word    (dmp_wr_word),
      .dmp_wr_data    (dmp_wr_data),
      .sch_dmp_gnt    (sch_dmp_gnt),
      .dec_desc       (sch_dec_desc),
      .ldpc_rd_req    (ldpc_rd_req),
      .ldpc_rd_word   (ldpc_rd_word),
      .sch_ldpc_rgnt  (sch_ldpc_rgnt),
      .sch_ldpc_rvalid(sch_ldpc_rvalid),
      .sch_ldpc_rdata (sch_ldpc_rdata),
      .ldpc_wr_req    (ldpc_wr_req),
      .ldpc_wr_word   (ldpc_wr_word),
      .ldpc_wr_data   (ldpc_wr_data),
      .sch_ldpc_wgnt  (sch_ldpc_wgnt),
      .out_rd_req     (out_rd_req),
      .out_rd_page    (out_rd_page),
      .out_rd_word    (out_rd_word),
      .sch_out_gnt    (sch_out_gnt),
      .sch_out_rvalid (sch_out_rvalid),
      .sch_out_rdata  (sch_out_rdata),
      .pt_wr_en       (pt_wr_en),
      .pt_wr_addr     (pt_wr_addr),
      .pt_wr_page     (pt_wr_page),
      .rec_pt_req     (rec_pt_req),
      .rec_pt_addr    (rec_pt_addr),
      .rec_pt_gnt     (rec_pt_gnt),
      .free_pt_req    (free_pt_req),
      .free_pt_addr   (free_pt_addr),
      .free_pt_gnt    (free_pt_gnt),
      .pt_rd_page     (pt_rd_page)
  );

  // ADMISSION AND PAGES
  dbd_sch_adm u_adm (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_vno_en        (cfg_vno_en),
      .cfg_vno_quota     (cfg_vno_quota),
      .hdr_adm_valid     (hdr_adm_valid),
      .sch_adm_ready     (sch_adm_ready),
      .hdr_adm_car       (hdr_adm_car),
      .hdr_adm_vno       (hdr_adm_vno),
      .hdr_adm_slot      (hdr_adm_slot),
      .hdr_adm_modcod    (hdr_adm_modcod),
      .hdr_adm_mc        (hdr_adm_mc),
      .hdr_adm_dir       (hdr_adm_dir),
      .hdr_adm_timing    (hdr_adm_timing),
      .hdr_adm_sfn       (hdr_adm_sfn),
      .hdr_adm_sftime    (hdr_adm_sftime),
      .hdr_adm_freq      (hdr_adm_freq),
      .sch_adm_valid     (sch_adm_valid),
      .sch_adm_car       (sch_adm_car),
      .sch_adm_grant     (sch_adm_grant),
      .sch_adm_desc      (sch_adm_desc),
      .meta_wr_en        (meta_wr_en),
      .meta_wr_addr      (meta_wr_addr),
      .meta_wr_data      (meta_wr_data),
      .pt_wr_en          (pt_wr_en),
      .pt_wr_addr        (pt_wr_addr),
      .pt_wr_page        (pt_wr_page),
      .dmp_end_desc      (dmp_end_desc),
      .dmp_end_vno       (dmp_end_vno),
      .dmp_end_valid     (dmp_end_valid),
      .dmp_end_code      (dmp_end_code),
      .done_flush_valid  (done_flush_valid),
      .done_flush_desc   (done_flush_desc),
      .queue_flush_valid (queue_flush_valid),
      .queue_flush_desc  (queue_flush_desc),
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
      .sch_vno_idle      (sch_vno_idle),
      .sch_vno_pages     (sch_vno_pages)
  );

  // QUEUES
  dbd_sch_fifo u_fifo (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_vno_en       (cfg_vno_en),
      .push_valid       (push_valid),
      .push_vno         (dmp_end_vno),
      .push_desc        (dmp_end_desc),
      .pop_valid        (pop_valid),
      .pop_vno          (pop_vno),
      .fifo_head        (fifo_head),
      .fifo_nonempty    (fifo_nonempty),
      .queue_flush_valid(queue_flush_valid),
      .queue_flush_desc (queue_flush_desc)
  );

  // DISPATCH AND RECORDS
  dbd_sch_drr u_drr (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_vno_en       (cfg_vno_en),
      .cfg_vno_quantum  (cfg_vno_quantum),
      .cfg_vno_icap     (cfg_vno_icap),
      .out_ring_avail   (out_ring_avail),
      .fifo_head        (fifo_head),
      .fifo_nonempty    (fifo_nonempty),
      .pop_valid        (pop_valid),
      .pop_vno          (pop_vno),
      .meta_wr_en       (meta_wr_en),
      .meta_wr_addr     (meta_wr_addr),
      .meta_wr_data     (meta_wr_data),
      .dmp_end_valid    (dmp_end_valid),
      .dmp_end_desc     (dmp_end_desc),
      .dmp_end_esno     (dmp_end_esno),
      .sch_dec_valid    (sch_dec_valid),
      .ldpc_dec_ready   (ldpc_dec_ready),
      .sch_dec_desc     (sch_dec_desc),
      .sch_dec_dir      (sch_dec_dir),
      .sch_dec_icap     (sch_dec_icap),
      .sch_resv_valid   (sch_resv_valid),
      .sch_resv_vno     (sch_resv_vno),
      .ldpc_done_valid  (ldpc_done_valid),
      .ldpc_done_desc   (ldpc_done_desc),
      .ldpc_done_iters  (ldpc_done_iters),
      .ldpc_done_clocks (ldpc_done_clocks),
      .ldpc_done_synd_ok(ldpc_done_synd_ok),
      .ldpc_done_crc_ok (ldpc_done_crc_ok),
      .sch_dstat_valid  (sch_dstat_valid),
      .sch_dstat_vno    (sch_dstat_vno),
      .sch_dstat_clocks (sch_dstat_clocks),
      .sch_dstat_iters  (sch_dstat_iters),
      .sch_unresv_valid (sch_unresv_valid),
      .sch_unresv_vno   (sch_unresv_vno),
      .done_flush_valid (done_flush_valid),
      .done_flush_desc  (done_flush_desc),
      .rec_pt_req       (rec_pt_req),
      .rec_pt_addr      (rec_pt_addr),
      .rec_pt_gnt       (rec_pt_gnt),
      .pt_rd_page       (pt_rd_page),
      .sch_rec_valid    (sch_rec_valid),
      .out_rec_ready    (out_rec_ready),
      .sch_rec_desc     (sch_rec_desc),
      .sch_rec_page     (sch_rec_page),
      .sch_rec_vno      (sch_rec_vno),
      .sch_rec_car      (sch_rec_car),
      .sch_rec_sfn      (sch_rec_sfn),
      .sch_rec_slot     (sch_rec_slot),
      .sch_rec_modcod   (sch_rec_modcod),
      .sch_rec_mod      (sch_rec_mod),
      .sch_rec_code     (sch_rec_code),
      .sch_rec_long     (sch_rec_long),
      .sch_rec_sftime   (sch_rec_sftime),
      .sch_rec_esno     (sch_rec_esno),
      .sch_rec_timing   (sch_rec_timing),
      .sch_rec_freq     (sch_rec_freq),
      .sch_rec_iters    (sch_rec_iters),
      .sch_rec_synd_ok  (sch_rec_synd_ok),
      .sch_rec_crc_ok   (sch_rec_crc_ok),
      .sch_rec_clocks   (sch_rec_clocks),
      .sch_rec_bytes    (sch_rec_bytes)
  );

  // The bus error of a release is counted by dbd_out, the pages are freed the same way.
  wire unused_rel_err = out_rel_err;

endmodule
