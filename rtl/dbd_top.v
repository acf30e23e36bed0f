// Dumai-BDM top level: eleven units on one clock.
module dbd_top (
    clk,
    rst_n,
    adc_valid,
    adc_i,
    adc_q,
    tmr_timestamp,
    tmr_sf_strobe,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    irq
);

  `include "dbd_defs.vh"

  // PORTS
  input wire clk;
  input wire rst_n;
  input wire adc_valid;
  input wire [DBD_SAMP_W-1:0] adc_i;
  input wire [DBD_SAMP_W-1:0] adc_q;
  input wire [DBD_TIME_W-1:0] tmr_timestamp;
  input wire tmr_sf_strobe;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [DBD_APB_AW-1:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire [DBD_AXI_IDW-1:0] m_axi_awid;
  output wire [DBD_AXI_AW-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [DBD_AXI_DW-1:0] m_axi_wdata;
  output wire [7:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [DBD_AXI_IDW-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [DBD_NVNO-1:0] irq;

  // RESET
  wire rst_sync_n;

  dbd_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_async_n(rst_n),
      .rst_sync_n (rst_sync_n)
  );

  // DOWN-CONVERTER
  wire [                       7:0] ddc_mf_valid;
  wire [                     127:0] ddc_mf_i;
  wire [                     127:0] ddc_mf_q;
  wire [                       7:0] ddc_mf_sf;
  wire [                      15:0] ddc_mf_sfn;
  wire                              ddc_sf_pulse;
  wire [                       1:0] ddc_sfn;
  wire [                      47:0] ddc_sf_time;

  // MATCHED FILTER
  wire                              mf_cfg_ready;
  wire [                      31:0] mf_cfg_rdata;
  wire                              mf_cfg_err;
  wire                              mf_valid;
  wire [                       2:0] mf_car;
  wire [                      15:0] mf_i;
  wire [                      15:0] mf_q;
  wire [                      31:0] mf_count;
  wire                              mf_sf;
  wire [                       1:0] mf_sfn;
  wire [                       7:0] mf_ovf;

  // BURST TIME PLAN
  wire                              btp_cfg_ready;
  wire [                      31:0] btp_cfg_rdata;
  wire                              btp_cfg_err;
  wire                              btp_win_valid;
  wire [                       2:0] btp_win_car;
  wire [                       2:0] btp_win_vno;
  wire [                      10:0] btp_win_slot;
  wire [                      23:0] btp_win_start;
  wire [                      15:0] btp_win_len;
  wire [                       7:0] btp_win_mcmask;
  wire [                       1:0] btp_win_sfn;
  wire                              btp_ooo_valid;
  wire [                       2:0] btp_ooo_vno;

  // DETECTION
  wire                              det_cfg_ready;
  wire [                      31:0] det_cfg_rdata;
  wire                              det_cfg_err;
  wire                              det_sym_valid;
  wire [                       2:0] det_sym_car;
  wire [                       1:0] det_sym_kind;
  wire                              det_sym_last;
  wire [                      15:0] det_sym_i;
  wire [                      15:0] det_sym_q;
  wire [                       1:0] det_sym_tag;
  wire                              det_bst_valid;
  wire [                       2:0] det_bst_car;
  wire [                       2:0] det_bst_vno;
  wire [                      10:0] det_bst_slot;
  wire [                      15:0] det_bst_len;
  wire [                       7:0] det_bst_mcmask;
  wire [                       6:0] det_bst_l0;
  wire [                      31:0] det_bst_timing;
  wire [                       1:0] det_bst_sfn;
  wire [                      47:0] det_bst_sftime;
  wire                              det_evt0_valid;
  wire [                       2:0] det_evt0_vno;
  wire [                       3:0] det_evt0_code;
  wire                              det_evt1_valid;
  wire [                       2:0] det_evt1_vno;
  wire [                       3:0] det_evt1_code;

  // ESTIMATOR
  wire                              lre_pre_cred;
  wire                              lre_est_valid;
  wire [             DBD_CAR_W-1:0] lre_est_car;
  wire [            DBD_FREQ_W-1:0] lre_est_freq;
  wire [           DBD_PHASE_W-1:0] lre_est_phase;
  wire                              lre_sym_valid;
  wire [             DBD_CAR_W-1:0] lre_sym_car;
  wire [            DBD_KIND_W-1:0] lre_sym_kind;
  wire                              lre_sym_last;
  wire [            DBD_SAMP_W-1:0] lre_sym_i;
  wire [            DBD_SAMP_W-1:0] lre_sym_q;
  wire [                       1:0] lre_sym_tag;

  // HEADER
  wire [              DBD_NCAR-1:0] hdr_free;
  wire                              hdr_res_valid;
  wire [             DBD_CAR_W-1:0] hdr_res_car;
  wire                              hdr_res_pass;
  wire [          DBD_HDR_SYMS-1:0] hdr_res_bits;
  wire [              DBD_MC_W-1:0] hdr_res_mc;
  wire                              hdr_evt_valid;
  wire [             DBD_VNO_W-1:0] hdr_evt_vno;
  wire [             DBD_EVT_W-1:0] hdr_evt_code;
  wire                              hdr_adm_valid;
  wire [             DBD_CAR_W-1:0] hdr_adm_car;
  wire [             DBD_VNO_W-1:0] hdr_adm_vno;
  wire [            DBD_SLOT_W-1:0] hdr_adm_slot;
  wire [          DBD_MODCOD_W-1:0] hdr_adm_modcod;
  wire [              DBD_MC_W-1:0] hdr_adm_mc;
  wire [             DBD_DIR_W-1:0] hdr_adm_dir;
  wire [          DBD_TIMING_W-1:0] hdr_adm_timing;
  wire [             DBD_SFN_W-1:0] hdr_adm_sfn;
  wire [            DBD_TIME_W-1:0] hdr_adm_sftime;
  wire [            DBD_FREQ_W-1:0] hdr_adm_freq;
  wire [             DBD_NCODE-1:0] hdr_code_pend;
  wire                              hdr_cfg_ready;
  wire [                      31:0] hdr_cfg_rdata;
  wire                              hdr_cfg_err;

  // TRACKING
  wire                              trk_cred_valid;
  wire [             DBD_CAR_W-1:0] trk_cred_car;
  wire                              trk_seg_valid;
  wire [             DBD_CAR_W-1:0] trk_seg_car;
  wire                              trk_seg_first;
  wire                              trk_seg_last;
  wire [            DBD_SAMP_W-1:0] trk_seg_i;
  wire [            DBD_SAMP_W-1:0] trk_seg_q;
  wire [              DBD_MC_W-1:0] trk_seg_mc;
  wire [           DBD_SCALE_W-1:0] trk_seg_scale;
  wire                              trk_bend_valid;
  wire [             DBD_CAR_W-1:0] trk_bend_car;
  wire [             DBD_END_W-1:0] trk_bend_code;
  wire [            DBD_ESNO_W-1:0] trk_bend_esno;

  // DEMAPPER
  wire                              dmp_seg_ready;
  wire                              dmp_wr_req;
  wire [            DBD_DESC_W-1:0] dmp_wr_desc;
  wire [         DBD_CW_WORD_W-1:0] dmp_wr_word;
  wire [            DBD_WORD_W-1:0] dmp_wr_data;
  wire                              dmp_end_valid;
  wire [            DBD_DESC_W-1:0] dmp_end_desc;
  wire [             DBD_END_W-1:0] dmp_end_code;
  wire [            DBD_ESNO_W-1:0] dmp_end_esno;

  // SCHEDULER
  wire                              sch_adm_ready;
  wire                              sch_adm_valid;
  wire [             DBD_CAR_W-1:0] sch_adm_car;
  wire                              sch_adm_grant;
  wire [            DBD_DESC_W-1:0] sch_adm_desc;
  wire                              sch_dmp_gnt;
  wire                              sch_ldpc_rgnt;
  wire                              sch_ldpc_rvalid;
  wire [            DBD_WORD_W-1:0] sch_ldpc_rdata;
  wire                              sch_ldpc_wgnt;
  wire                              sch_dec_valid;
  wire [            DBD_DESC_W-1:0] sch_dec_desc;
  wire [             DBD_DIR_W-1:0] sch_dec_dir;
  wire [            DBD_ITER_W-1:0] sch_dec_icap;
  wire                              sch_code_rel_valid;
  wire [            DBD_CODE_W-1:0] sch_code_rel_id;
  wire                              sch_resv_valid;
  wire [             DBD_VNO_W-1:0] sch_resv_vno;
  wire                              sch_unresv_valid;
  wire [             DBD_VNO_W-1:0] sch_unresv_vno;
  wire                              sch_rec_valid;
  wire [            DBD_DESC_W-1:0] sch_rec_desc;
  wire [            DBD_PAGE_W-1:0] sch_rec_page;
  wire [             DBD_VNO_W-1:0] sch_rec_vno;
  wire [             DBD_CAR_W-1:0] sch_rec_car;
  wire [             DBD_SFN_W-1:0] sch_rec_sfn;
  wire [            DBD_SLOT_W-1:0] sch_rec_slot;
  wire [          DBD_MODCOD_W-1:0] sch_rec_modcod;
  wire [                       1:0] sch_rec_mod;
  wire [            DBD_CODE_W-1:0] sch_rec_code;
  wire                              sch_rec_long;
  wire [            DBD_TIME_W-1:0] sch_rec_sftime;
  wire [            DBD_ESNO_W-1:0] sch_rec_esno;
  wire [          DBD_TIMING_W-1:0] sch_rec_timing;
  wire [            DBD_FREQ_W-1:0] sch_rec_freq;
  wire [            DBD_ITER_W-1:0] sch_rec_iters;
  wire                              sch_rec_synd_ok;
  wire                              sch_rec_crc_ok;
  wire [            DBD_DCLK_W-1:0] sch_rec_clocks;
  wire [                      15:0] sch_rec_bytes;
  wire                              sch_out_gnt;
  wire                              sch_out_rvalid;
  wire [            DBD_WORD_W-1:0] sch_out_rdata;
  wire [              DBD_NVNO-1:0] sch_vno_idle;
  wire [  DBD_NVNO*DBD_QUOTA_W-1:0] sch_vno_pages;
  wire                              sch_evt_valid;
  wire [             DBD_VNO_W-1:0] sch_evt_vno;
  wire [             DBD_EVT_W-1:0] sch_evt_code;
  wire                              sch_dstat_valid;
  wire [             DBD_VNO_W-1:0] sch_dstat_vno;
  wire [            DBD_DCLK_W-1:0] sch_dstat_clocks;
  wire [            DBD_ITER_W-1:0] sch_dstat_iters;

  // DECODER
  wire                              ldpc_cfg_ready;
  wire [                      31:0] ldpc_cfg_rdata;
  wire                              ldpc_cfg_err;
  wire [   DBD_NCODE*DBD_DIR_W-1:0] ldpc_dir;
  wire                              ldpc_dec_ready;
  wire                              ldpc_rd_req;
  wire [         DBD_CW_WORD_W-1:0] ldpc_rd_word;
  wire                              ldpc_wr_req;
  wire [         DBD_CW_WORD_W-1:0] ldpc_wr_word;
  wire [            DBD_WORD_W-1:0] ldpc_wr_data;
  wire                              ldpc_done_valid;
  wire [            DBD_DESC_W-1:0] ldpc_done_desc;
  wire [            DBD_ITER_W-1:0] ldpc_done_iters;
  wire [            DBD_DCLK_W-1:0] ldpc_done_clocks;
  wire                              ldpc_done_synd_ok;
  wire                              ldpc_done_crc_ok;

  // OUTPUT AND REGISTERS
  wire [            DBD_CFG_AW-1:0] cfg_addr;
  wire [                      31:0] cfg_wdata;
  wire                              cfg_write;
  wire                              cfg_mf_valid;
  wire                              cfg_btp_valid;
  wire                              cfg_det_valid;
  wire                              cfg_hdr_valid;
  wire                              cfg_ldpc_valid;
  wire [              DBD_NCAR-1:0] cfg_car_en;
  wire [            DBD_NCAR*3-1:0] cfg_car_decim;
  wire [            DBD_NCAR*2-1:0] cfg_car_rolloff;
  wire [  DBD_NCAR*DBD_UWSEL_W-1:0] cfg_car_uwsel;
  wire [     DBD_NCAR*DBD_L0_W-1:0] cfg_car_l0;
  wire [    DBD_NCAR*DBD_WIN_W-1:0] cfg_car_win;
  wire [           DBD_NCAR*32-1:0] cfg_car_nco;
  wire [           DBD_NCAR*32-1:0] cfg_car_mfstep;
  wire [           DBD_NCAR*24-1:0] cfg_car_cps;
  wire [           DBD_NCAR*24-1:0] cfg_car_dueofs;
  wire [           DBD_NCAR*11-1:0] cfg_car_rbase;
  wire [           DBD_NCAR*12-1:0] cfg_car_rsize;
  wire [            DBD_NCAR*8-1:0] cfg_car_loop;
  wire [            DBD_NCAR*8-1:0] cfg_car_fdelay;
  wire [              DBD_NVNO-1:0] cfg_vno_en;
  wire [  DBD_NVNO*DBD_QUOTA_W-1:0] cfg_vno_quota;
  wire [DBD_NVNO*DBD_QUANTUM_W-1:0] cfg_vno_quantum;
  wire [   DBD_NVNO*DBD_ITER_W-1:0] cfg_vno_icap;
  wire [                      15:0] cfg_det_eta;
  wire [                       2:0] cfg_hdr_dmax;
  wire [              DBD_NVNO-1:0] out_ring_avail;
  wire                              out_rec_ready;
  wire                              out_rel_valid;
  wire [            DBD_DESC_W-1:0] out_rel_desc;
  wire                              out_rel_err;
  wire                              out_rd_req;
  wire [            DBD_PAGE_W-1:0] out_rd_page;
  wire [         DBD_CW_WORD_W-1:0] out_rd_word;

  dbd_ddc u_ddc (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .adc_valid    (adc_valid),
      .adc_i        (adc_i),
      .adc_q        (adc_q),
      .tmr_timestamp(tmr_timestamp),
      .tmr_sf_strobe(tmr_sf_strobe),
      .cfg_car_en   (cfg_car_en),
      .cfg_car_decim(cfg_car_decim),
      .cfg_car_nco  (cfg_car_nco),
      .ddc_mf_valid (ddc_mf_valid),
      .ddc_mf_i     (ddc_mf_i),
      .ddc_mf_q     (ddc_mf_q),
      .ddc_mf_sf    (ddc_mf_sf),
      .ddc_mf_sfn   (ddc_mf_sfn),
      .ddc_sf_pulse (ddc_sf_pulse),
      .ddc_sfn      (ddc_sfn),
      .ddc_sf_time  (ddc_sf_time)
  );

  dbd_mf u_mf (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .ddc_mf_valid   (ddc_mf_valid),
      .ddc_mf_i       (ddc_mf_i),
      .ddc_mf_q       (ddc_mf_q),
      .ddc_mf_sf      (ddc_mf_sf),
      .ddc_mf_sfn     (ddc_mf_sfn),
      .cfg_car_en     (cfg_car_en),
      .cfg_car_rolloff(cfg_car_rolloff),
      .cfg_car_mfstep (cfg_car_mfstep),
      .cfg_addr       (cfg_addr),
      .cfg_wdata      (cfg_wdata),
      .cfg_write      (cfg_write),
      .cfg_mf_valid   (cfg_mf_valid),
      .mf_cfg_ready   (mf_cfg_ready),
      .mf_cfg_rdata   (mf_cfg_rdata),
      .mf_cfg_err     (mf_cfg_err),
      .mf_valid       (mf_valid),
      .mf_car         (mf_car),
      .mf_i           (mf_i),
      .mf_q           (mf_q),
      .mf_count       (mf_count),
      .mf_sf          (mf_sf),
      .mf_sfn         (mf_sfn),
      .mf_ovf         (mf_ovf)
  );

  dbd_btp u_btp (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .ddc_sf_pulse  (ddc_sf_pulse),
      .ddc_sfn       (ddc_sfn),
      .cfg_car_en    (cfg_car_en),
      .cfg_car_cps   (cfg_car_cps),
      .cfg_car_dueofs(cfg_car_dueofs),
      .cfg_vno_en    (cfg_vno_en),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_write     (cfg_write),
      .cfg_btp_valid (cfg_btp_valid),
      .btp_cfg_ready (btp_cfg_ready),
      .btp_cfg_rdata (btp_cfg_rdata),
      .btp_cfg_err   (btp_cfg_err),
      .btp_win_valid (btp_win_valid),
      .btp_win_car   (btp_win_car),
      .btp_win_vno   (btp_win_vno),
      .btp_win_slot  (btp_win_slot),
      .btp_win_start (btp_win_start),
      .btp_win_len   (btp_win_len),
      .btp_win_mcmask(btp_win_mcmask),
      .btp_win_sfn   (btp_win_sfn),
      .btp_ooo_valid (btp_ooo_valid),
      .btp_ooo_vno   (btp_ooo_vno)
  );

  dbd_det u_det (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .mf_valid      (mf_valid),
      .mf_car        (mf_car),
      .mf_i          (mf_i),
      .mf_q          (mf_q),
      .mf_count      (mf_count),
      .mf_sf         (mf_sf),
      .mf_sfn        (mf_sfn),
      .btp_win_valid (btp_win_valid),
      .btp_win_car   (btp_win_car),
      .btp_win_vno   (btp_win_vno),
      .btp_win_slot  (btp_win_slot),
      .btp_win_start (btp_win_start),
      .btp_win_len   (btp_win_len),
      .btp_win_mcmask(btp_win_mcmask),
      .btp_win_sfn   (btp_win_sfn),
      .ddc_sf_pulse  (ddc_sf_pulse),
      .ddc_sfn       (ddc_sfn),
      .ddc_sf_time   (ddc_sf_time),
      .cfg_car_en    (cfg_car_en),
      .cfg_car_uwsel (cfg_car_uwsel),
      .cfg_car_l0    (cfg_car_l0),
      .cfg_car_win   (cfg_car_win),
      .cfg_car_rbase (cfg_car_rbase),
      .cfg_car_rsize (cfg_car_rsize),
      .cfg_car_loop  (cfg_car_loop),
      .cfg_car_fdelay(cfg_car_fdelay),
      .cfg_det_eta   (cfg_det_eta),
      .lre_pre_cred  (lre_pre_cred),
      .lre_est_valid (lre_est_valid),
      .lre_est_car   (lre_est_car),
      .hdr_free      (hdr_free),
      .hdr_res_valid (hdr_res_valid),
      .hdr_res_car   (hdr_res_car),
      .hdr_res_pass  (hdr_res_pass),
      .hdr_res_mc    (hdr_res_mc),
      .sch_adm_valid (sch_adm_valid),
      .sch_adm_car   (sch_adm_car),
      .sch_adm_grant (sch_adm_grant),
      .trk_cred_valid(trk_cred_valid),
      .trk_cred_car  (trk_cred_car),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_write     (cfg_write),
      .cfg_det_valid (cfg_det_valid),
      .det_cfg_ready (det_cfg_ready),
      .det_cfg_rdata (det_cfg_rdata),
      .det_cfg_err   (det_cfg_err),
      .det_sym_valid (det_sym_valid),
      .det_sym_car   (det_sym_car),
      .det_sym_kind  (det_sym_kind),
      .det_sym_last  (det_sym_last),
      .det_sym_i     (det_sym_i),
      .det_sym_q     (det_sym_q),
      .det_sym_tag   (det_sym_tag),
      .det_bst_valid (det_bst_valid),
      .det_bst_car   (det_bst_car),
      .det_bst_vno   (det_bst_vno),
      .det_bst_slot  (det_bst_slot),
      .det_bst_len   (det_bst_len),
      .det_bst_mcmask(det_bst_mcmask),
      .det_bst_l0    (det_bst_l0),
      .det_bst_timing(det_bst_timing),
      .det_bst_sfn   (det_bst_sfn),
      .det_bst_sftime(det_bst_sftime),
      .det_evt0_valid(det_evt0_valid),
      .det_evt0_vno  (det_evt0_vno),
      .det_evt0_code (det_evt0_code),
      .det_evt1_valid(det_evt1_valid),
      .det_evt1_vno  (det_evt1_vno),
      .det_evt1_code (det_evt1_code)
  );

  dbd_lre u_lre (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .det_sym_valid(det_sym_valid),
      .det_sym_car  (det_sym_car),
      .det_sym_kind (det_sym_kind),
      .det_sym_last (det_sym_last),
      .det_sym_i    (det_sym_i),
      .det_sym_q    (det_sym_q),
      .det_sym_tag  (det_sym_tag),
      .lre_pre_cred (lre_pre_cred),
      .lre_est_valid(lre_est_valid),
      .lre_est_car  (lre_est_car),
      .lre_est_freq (lre_est_freq),
      .lre_est_phase(lre_est_phase),
      .lre_sym_valid(lre_sym_valid),
      .lre_sym_car  (lre_sym_car),
      .lre_sym_kind (lre_sym_kind),
      .lre_sym_last (lre_sym_last),
      .lre_sym_i    (lre_sym_i),
      .lre_sym_q    (lre_sym_q),
      .lre_sym_tag  (lre_sym_tag)
  );

  dbd_hdr u_hdr (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .lre_sym_valid (lre_sym_valid),
      .lre_sym_car   (lre_sym_car),
      .lre_sym_kind  (lre_sym_kind),
      .lre_sym_last  (lre_sym_last),
      .lre_sym_i     (lre_sym_i),
      .lre_sym_q     (lre_sym_q),
      .lre_est_valid (lre_est_valid),
      .lre_est_car   (lre_est_car),
      .lre_est_freq  (lre_est_freq),
      .det_bst_valid (det_bst_valid),
      .det_bst_car   (det_bst_car),
      .det_bst_vno   (det_bst_vno),
      .det_bst_slot  (det_bst_slot),
      .det_bst_len   (det_bst_len),
      .det_bst_mcmask(det_bst_mcmask),
      .det_bst_l0    (det_bst_l0),
      .det_bst_timing(det_bst_timing),
      .det_bst_sfn   (det_bst_sfn),
      .det_bst_sftime(det_bst_sftime),
      .hdr_free      (hdr_free),
      .hdr_res_valid (hdr_res_valid),
      .hdr_res_car   (hdr_res_car),
      .hdr_res_pass  (hdr_res_pass),
      .hdr_res_bits  (hdr_res_bits),
      .hdr_res_mc    (hdr_res_mc),
      .hdr_evt_valid (hdr_evt_valid),
      .hdr_evt_vno   (hdr_evt_vno),
      .hdr_evt_code  (hdr_evt_code),
      .hdr_adm_valid (hdr_adm_valid),
      .sch_adm_ready (sch_adm_ready),
      .hdr_adm_car   (hdr_adm_car),
      .hdr_adm_vno   (hdr_adm_vno),
      .hdr_adm_slot  (hdr_adm_slot),
      .hdr_adm_modcod(hdr_adm_modcod),
      .hdr_adm_mc    (hdr_adm_mc),
      .hdr_adm_dir   (hdr_adm_dir),
      .hdr_adm_timing(hdr_adm_timing),
      .hdr_adm_sfn   (hdr_adm_sfn),
      .hdr_adm_sftime(hdr_adm_sftime),
      .hdr_adm_freq  (hdr_adm_freq),
      .hdr_code_pend (hdr_code_pend),
      .ldpc_dir      (ldpc_dir),
      .cfg_hdr_dmax  (cfg_hdr_dmax),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_write     (cfg_write),
      .cfg_hdr_valid (cfg_hdr_valid),
      .hdr_cfg_ready (hdr_cfg_ready),
      .hdr_cfg_rdata (hdr_cfg_rdata),
      .hdr_cfg_err   (hdr_cfg_err)
  );

  dbd_trk u_trk (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .lre_sym_valid (lre_sym_valid),
      .lre_sym_car   (lre_sym_car),
      .lre_sym_kind  (lre_sym_kind),
      .lre_sym_last  (lre_sym_last),
      .lre_sym_i     (lre_sym_i),
      .lre_sym_q     (lre_sym_q),
      .lre_sym_tag   (lre_sym_tag),
      .hdr_res_valid (hdr_res_valid),
      .hdr_res_car   (hdr_res_car),
      .hdr_res_pass  (hdr_res_pass),
      .hdr_res_bits  (hdr_res_bits),
      .hdr_res_mc    (hdr_res_mc),
      .trk_cred_valid(trk_cred_valid),
      .trk_cred_car  (trk_cred_car),
      .dmp_seg_ready (dmp_seg_ready),
      .trk_seg_valid (trk_seg_valid),
      .trk_seg_car   (trk_seg_car),
      .trk_seg_first (trk_seg_first),
      .trk_seg_last  (trk_seg_last),
      .trk_seg_i     (trk_seg_i),
      .trk_seg_q     (trk_seg_q),
      .trk_seg_mc    (trk_seg_mc),
      .trk_seg_scale (trk_seg_scale),
      .trk_bend_valid(trk_bend_valid),
      .trk_bend_car  (trk_bend_car),
      .trk_bend_code (trk_bend_code),
      .trk_bend_esno (trk_bend_esno)
  );

  dbd_dmp u_dmp (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .trk_seg_valid (trk_seg_valid),
      .trk_seg_car   (trk_seg_car),
      .trk_seg_first (trk_seg_first),
      .trk_seg_last  (trk_seg_last),
      .trk_seg_i     (trk_seg_i),
      .trk_seg_q     (trk_seg_q),
      .trk_seg_mc    (trk_seg_mc),
      .trk_seg_scale (trk_seg_scale),
      .dmp_seg_ready (dmp_seg_ready),
      .trk_bend_valid(trk_bend_valid),
      .trk_bend_car  (trk_bend_car),
      .trk_bend_code (trk_bend_code),
      .trk_bend_esno (trk_bend_esno),
      .sch_adm_valid (sch_adm_valid),
      .sch_adm_car   (sch_adm_car),
      .sch_adm_grant (sch_adm_grant),
      .sch_adm_desc  (sch_adm_desc),
      .dmp_wr_req    (dmp_wr_req),
      .sch_dmp_gnt   (sch_dmp_gnt),
      .dmp_wr_desc   (dmp_wr_desc),
      .dmp_wr_word   (dmp_wr_word),
      .dmp_wr_data   (dmp_wr_data),
      .dmp_end_valid (dmp_end_valid),
      .dmp_end_desc  (dmp_end_desc),
      .dmp_end_code  (dmp_end_code),
      .dmp_end_esno  (dmp_end_esno)
  );

  dbd_sch u_sch (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .cfg_vno_en        (cfg_vno_en),
      .cfg_vno_quota     (cfg_vno_quota),
      .cfg_vno_quantum   (cfg_vno_quantum),
      .cfg_vno_icap      (cfg_vno_icap),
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
      .dmp_wr_req        (dmp_wr_req),
      .sch_dmp_gnt       (sch_dmp_gnt),
      .dmp_wr_desc       (dmp_wr_desc),
      .dmp_wr_word       (dmp_wr_word),
      .dmp_wr_data       (dmp_wr_data),
      .dmp_end_valid     (dmp_end_valid),
      .dmp_end_desc      (dmp_end_desc),
      .dmp_end_code      (dmp_end_code),
      .dmp_end_esno      (dmp_end_esno),
      .ldpc_rd_req       (ldpc_rd_req),
      .sch_ldpc_rgnt     (sch_ldpc_rgnt),
      .ldpc_rd_word      (ldpc_rd_word),
      .sch_ldpc_rvalid   (sch_ldpc_rvalid),
      .sch_ldpc_rdata    (sch_ldpc_rdata),
      .ldpc_wr_req       (ldpc_wr_req),
      .sch_ldpc_wgnt     (sch_ldpc_wgnt),
      .ldpc_wr_word      (ldpc_wr_word),
      .ldpc_wr_data      (ldpc_wr_data),
      .sch_dec_valid     (sch_dec_valid),
      .ldpc_dec_ready    (ldpc_dec_ready),
      .sch_dec_desc      (sch_dec_desc),
      .sch_dec_dir       (sch_dec_dir),
      .sch_dec_icap      (sch_dec_icap),
      .ldpc_done_valid   (ldpc_done_valid),
      .ldpc_done_desc    (ldpc_done_desc),
      .ldpc_done_iters   (ldpc_done_iters),
      .ldpc_done_clocks  (ldpc_done_clocks),
      .ldpc_done_synd_ok (ldpc_done_synd_ok),
      .ldpc_done_crc_ok  (ldpc_done_crc_ok),
      .sch_code_rel_valid(sch_code_rel_valid),
      .sch_code_rel_id   (sch_code_rel_id),
      .out_ring_avail    (out_ring_avail),
      .sch_resv_valid    (sch_resv_valid),
      .sch_resv_vno      (sch_resv_vno),
      .sch_unresv_valid  (sch_unresv_valid),
      .sch_unresv_vno    (sch_unresv_vno),
      .sch_rec_valid     (sch_rec_valid),
      .out_rec_ready     (out_rec_ready),
      .sch_rec_desc      (sch_rec_desc),
      .sch_rec_page      (sch_rec_page),
      .sch_rec_vno       (sch_rec_vno),
      .sch_rec_car       (sch_rec_car),
      .sch_rec_sfn       (sch_rec_sfn),
      .sch_rec_slot      (sch_rec_slot),
      .sch_rec_modcod    (sch_rec_modcod),
      .sch_rec_mod       (sch_rec_mod),
      .sch_rec_code      (sch_rec_code),
      .sch_rec_long      (sch_rec_long),
      .sch_rec_sftime    (sch_rec_sftime),
      .sch_rec_esno      (sch_rec_esno),
      .sch_rec_timing    (sch_rec_timing),
      .sch_rec_freq      (sch_rec_freq),
      .sch_rec_iters     (sch_rec_iters),
      .sch_rec_synd_ok   (sch_rec_synd_ok),
      .sch_rec_crc_ok    (sch_rec_crc_ok),
      .sch_rec_clocks    (sch_rec_clocks),
      .sch_rec_bytes     (sch_rec_bytes),
      .out_rel_valid     (out_rel_valid),
      .out_rel_desc      (out_rel_desc),
      .out_rel_err       (out_rel_err),
      .out_rd_req        (out_rd_req),
      .sch_out_gnt       (sch_out_gnt),
      .out_rd_page       (out_rd_page),
      .out_rd_word       (out_rd_word),
      .sch_out_rvalid    (sch_out_rvalid),
      .sch_out_rdata     (sch_out_rdata),
      .sch_vno_idle      (sch_vno_idle),
      .sch_vno_pages     (sch_vno_pages),
      .sch_evt_valid     (sch_evt_valid),
      .sch_evt_vno       (sch_evt_vno),
      .sch_evt_code      (sch_evt_code),
      .sch_dstat_valid   (sch_dstat_valid),
      .sch_dstat_vno     (sch_dstat_vno),
      .sch_dstat_clocks  (sch_dstat_clocks),
      .sch_dstat_iters   (sch_dstat_iters)
  );

  dbd_ldpc u_ldpc (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .cfg_addr          (cfg_addr),
      .cfg_wdata         (cfg_wdata),
      .cfg_write         (cfg_write),
      .cfg_ldpc_valid    (cfg_ldpc_valid),
      .ldpc_cfg_ready    (ldpc_cfg_ready),
      .ldpc_cfg_rdata    (ldpc_cfg_rdata),
      .ldpc_cfg_err      (ldpc_cfg_err),
      .ldpc_dir          (ldpc_dir),
      .hdr_adm_valid     (hdr_adm_valid),
      .sch_adm_ready     (sch_adm_ready),
      .hdr_adm_mc        (hdr_adm_mc),
      .hdr_code_pend     (hdr_code_pend),
      .sch_code_rel_valid(sch_code_rel_valid),
      .sch_code_rel_id   (sch_code_rel_id),
      .sch_dec_valid     (sch_dec_valid),
      .ldpc_dec_ready    (ldpc_dec_ready),
      .sch_dec_desc      (sch_dec_desc),
      .sch_dec_dir       (sch_dec_dir),
      .sch_dec_icap      (sch_dec_icap),
      .ldpc_rd_req       (ldpc_rd_req),
      .sch_ldpc_rgnt     (sch_ldpc_rgnt),
      .ldpc_rd_word      (ldpc_rd_word),
      .sch_ldpc_rvalid   (sch_ldpc_rvalid),
      .sch_ldpc_rdata    (sch_ldpc_rdata),
      .ldpc_wr_req       (ldpc_wr_req),
      .sch_ldpc_wgnt     (sch_ldpc_wgnt),
      .ldpc_wr_word      (ldpc_wr_word),
      .ldpc_wr_data      (ldpc_wr_data),
      .ldpc_done_valid   (ldpc_done_valid),
      .ldpc_done_desc    (ldpc_done_desc),
      .ldpc_done_iters   (ldpc_done_iters),
      .ldpc_done_clocks  (ldpc_done_clocks),
      .ldpc_done_synd_ok (ldpc_done_synd_ok),
      .ldpc_done_crc_ok  (ldpc_done_crc_ok)
  );

  dbd_out u_out (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .cfg_addr        (cfg_addr),
      .cfg_wdata       (cfg_wdata),
      .cfg_write       (cfg_write),
      .cfg_mf_valid    (cfg_mf_valid),
      .cfg_btp_valid   (cfg_btp_valid),
      .cfg_det_valid   (cfg_det_valid),
      .cfg_hdr_valid   (cfg_hdr_valid),
      .cfg_ldpc_valid  (cfg_ldpc_valid),
      .mf_cfg_ready    (mf_cfg_ready),
      .mf_cfg_rdata    (mf_cfg_rdata),
      .mf_cfg_err      (mf_cfg_err),
      .btp_cfg_ready   (btp_cfg_ready),
      .btp_cfg_rdata   (btp_cfg_rdata),
      .btp_cfg_err     (btp_cfg_err),
      .det_cfg_ready   (det_cfg_ready),
      .det_cfg_rdata   (det_cfg_rdata),
      .det_cfg_err     (det_cfg_err),
      .hdr_cfg_ready   (hdr_cfg_ready),
      .hdr_cfg_rdata   (hdr_cfg_rdata),
      .hdr_cfg_err     (hdr_cfg_err),
      .ldpc_cfg_ready  (ldpc_cfg_ready),
      .ldpc_cfg_rdata  (ldpc_cfg_rdata),
      .ldpc_cfg_err    (ldpc_cfg_err),
      .cfg_car_en      (cfg_car_en),
      .cfg_car_decim   (cfg_car_decim),
      .cfg_car_rolloff (cfg_car_rolloff),
      .cfg_car_uwsel   (cfg_car_uwsel),
      .cfg_car_l0      (cfg_car_l0),
      .cfg_car_win     (cfg_car_win),
      .cfg_car_nco     (cfg_car_nco),
      .cfg_car_mfstep  (cfg_car_mfstep),
      .cfg_car_cps     (cfg_car_cps),
      .cfg_car_dueofs  (cfg_car_dueofs),
      .cfg_car_rbase   (cfg_car_rbase),
      .cfg_car_rsize   (cfg_car_rsize),
      .cfg_car_loop    (cfg_car_loop),
      .cfg_car_fdelay  (cfg_car_fdelay),
      .cfg_vno_en      (cfg_vno_en),
      .cfg_vno_quota   (cfg_vno_quota),
      .cfg_vno_quantum (cfg_vno_quantum),
      .cfg_vno_icap    (cfg_vno_icap),
      .cfg_det_eta     (cfg_det_eta),
      .cfg_hdr_dmax    (cfg_hdr_dmax),
      .det_evt0_valid  (det_evt0_valid),
      .det_evt0_vno    (det_evt0_vno),
      .det_evt0_code   (det_evt0_code),
      .det_evt1_valid  (det_evt1_valid),
      .det_evt1_vno    (det_evt1_vno),
      .det_evt1_code   (det_evt1_code),
      .hdr_evt_valid   (hdr_evt_valid),
      .hdr_evt_vno     (hdr_evt_vno),
      .hdr_evt_code    (hdr_evt_code),
      .sch_evt_valid   (sch_evt_valid),
      .sch_evt_vno     (sch_evt_vno),
      .sch_evt_code    (sch_evt_code),
      .btp_ooo_valid   (btp_ooo_valid),
      .btp_ooo_vno     (btp_ooo_vno),
      .sch_dstat_valid (sch_dstat_valid),
      .sch_dstat_vno   (sch_dstat_vno),
      .sch_dstat_clocks(sch_dstat_clocks),
      .sch_dstat_iters (sch_dstat_iters),
      .mf_ovf          (mf_ovf),
      .out_ring_avail  (out_ring_avail),
      .sch_resv_valid  (sch_resv_valid),
      .sch_resv_vno    (sch_resv_vno),
      .sch_unresv_valid(sch_unresv_valid),
      .sch_unresv_vno  (sch_unresv_vno),
      .sch_rec_valid   (sch_rec_valid),
      .out_rec_ready   (out_rec_ready),
      .sch_rec_desc    (sch_rec_desc),
      .sch_rec_page    (sch_rec_page),
      .sch_rec_vno     (sch_rec_vno),
      .sch_rec_car     (sch_rec_car),
      .sch_rec_sfn     (sch_rec_sfn),
      .sch_rec_slot    (sch_rec_slot),
      .sch_rec_modcod  (sch_rec_modcod),
      .sch_rec_mod     (sch_rec_mod),
      .sch_rec_code    (sch_rec_code),
      .sch_rec_long    (sch_rec_long),
      .sch_rec_sftime  (sch_rec_sftime),
      .sch_rec_esno    (sch_rec_esno),
      .sch_rec_timing  (sch_rec_timing),
      .sch_rec_freq    (sch_rec_freq),
      .sch_rec_iters   (sch_rec_iters),
      .sch_rec_synd_ok (sch_rec_synd_ok),
      .sch_rec_crc_ok  (sch_rec_crc_ok),
      .sch_rec_clocks  (sch_rec_clocks),
      .sch_rec_bytes   (sch_rec_bytes),
      .out_rel_valid   (out_rel_valid),
      .out_rel_desc    (out_rel_desc),
      .out_rel_err     (out_rel_err),
      .out_rd_req      (out_rd_req),
      .sch_out_gnt     (sch_out_gnt),
      .out_rd_page     (out_rd_page),
      .out_rd_word     (out_rd_word),
      .sch_out_rvalid  (sch_out_rvalid),
      .sch_out_rdata   (sch_out_rdata),
      .sch_vno_idle    (sch_vno_idle),
      .sch_vno_pages   (sch_vno_pages),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bid       (m_axi_bid),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready),
      .irq             (irq)
  );

endmodule
