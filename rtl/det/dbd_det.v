// Detection and symbol timing: sample buffer, unique-word acquisition and the per-carrier symbol stream.
module dbd_det (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            mf_valid,
    input  wire [     2:0] mf_car,
    input  wire [    15:0] mf_i,
    input  wire [    15:0] mf_q,
    input  wire [    31:0] mf_count,
    input  wire            mf_sf,
    input  wire [     1:0] mf_sfn,
    input  wire            btp_win_valid,
    input  wire [     2:0] btp_win_car,
    input  wire [     2:0] btp_win_vno,
    input  wire [    10:0] btp_win_slot,
    input  wire [    23:0] btp_win_start,
    input  wire [    15:0] btp_win_len,
    input  wire [     7:0] btp_win_mcmask,
    input  wire [     1:0] btp_win_sfn,
    input  wire            ddc_sf_pulse,
    input  wire [     1:0] ddc_sfn,
    input  wire [    47:0] ddc_sf_time,
    input  wire [     7:0] cfg_car_en,
    input  wire [ 8*2-1:0] cfg_car_uwsel,
    input  wire [ 8*7-1:0] cfg_car_l0,
    input  wire [ 8*5-1:0] cfg_car_win,
    input  wire [8*11-1:0] cfg_car_rbase,
    input  wire [8*12-1:0] cfg_car_rsize,
    input  wire [ 8*8-1:0] cfg_car_loop,
    input  wire [ 8*8-1:0] cfg_car_fdelay,
    input  wire [    15:0] cfg_det_eta,
    input  wire            lre_pre_cred,
    input  wire            lre_est_valid,
    input  wire [     2:0] lre_est_car,
    input  wire [     7:0] hdr_free,
    input  wire            hdr_res_valid,
    input  wire [     2:0] hdr_res_car,
    input  wire            hdr_res_pass,
    input  wire [    16:0] hdr_res_mc,
    input  wire            sch_adm_valid,
    input  wire [     2:0] sch_adm_car,
    input  wire            sch_adm_grant,
    input  wire            trk_cred_valid,
    input  wire [     2:0] trk_cred_car,
    input  wire [    13:0] cfg_addr,
    input  wire [    31:0] cfg_wdata,
    input  wire            cfg_write,
    input  wire            cfg_det_valid,
    output wire            det_cfg_ready,
    output wire [    31:0] det_cfg_rdata,
    output wire            det_cfg_err,
    output wire            det_sym_valid,
    output wire [     2:0] det_sym_car,
    output wire [     1:0] det_sym_kind,
    output wire            det_sym_last,
    output wire [    15:0] det_sym_i,
    output wire [    15:0] det_sym_q,
    output wire [     1:0] det_sym_tag,
    output wire            det_bst_valid,
    output wire [     2:0] det_bst_car,
    output wire [     2:0] det_bst_vno,
    output wire [    10:0] det_bst_slot,
    output wire [    15:0] det_bst_len,
    output wire [     7:0] det_bst_mcmask,
    output wire [     6:0] det_bst_l0,
    output wire [    31:0] det_bst_timing,
    output wire [     1:0] det_bst_sfn,
    output wire [    47:0] det_bst_sftime,
    output wire            det_evt0_valid,
    output wire [     2:0] det_evt0_vno,
    output wire [     3:0] det_evt0_code,
    output wire            det_evt1_valid,
    output wire [     2:0] det_evt1_vno,
    output wire [     3:0] det_evt1_code
);

  `include "dbd_defs.vh"
  `include "dbd_det_defs.vh"

  wire [ DBD_NUW*DET_UW_BITS-1:0] uw_table;

  // SAMPLE BUFFER
  wire                            fill_req;
  wire [           DBD_CAR_W-1:0] fill_car;
  wire [          DET_WIDX_W-1:0] fill_word;
  wire [                 4*8-1:0] fill_hot;
  wire                            wr_busy;
  wire                            fill_gnt;
  wire                            fill_ovr;
  wire                            acq_req;
  wire [           DBD_CAR_W-1:0] acq_car;
  wire [          DET_WIDX_W-1:0] acq_word;
  wire [                 4*8-1:0] acq_hot;
  wire                            acq_gnt;
  wire                            acq_ovr;
  wire [          DET_WORD_W-1:0] buf_rdata;
  wire [ DBD_NCAR*DET_WIDX_W-1:0] buf_nw;
  wire [            DBD_NCAR-1:0] buf_filled;
  wire [          DBD_NCAR*4-1:0] mark_valid;
  wire [DBD_NCAR*4*DBD_CNT_W-1:0] mark_count;
  wire [          DBD_NCAR*4-1:0] mark_missed;
  wire [        4*DBD_TIME_W-1:0] sf_time;

  dbd_det_buf u_buf (
      .clk          (clk),
      .rst_n        (rst_n),
      .mf_valid     (mf_valid),
      .mf_car       (mf_car),
      .mf_i         (mf_i),
      .mf_q         (mf_q),
      .mf_count     (mf_count),
      .mf_sf        (mf_sf),
      .mf_sfn       (mf_sfn),
      .ddc_sf_pulse (ddc_sf_pulse),
      .ddc_sfn      (ddc_sfn),
      .ddc_sf_time  (ddc_sf_time),
      .cfg_car_en   (cfg_car_en),
      .cfg_car_rbase(cfg_car_rbase),
      .cfg_car_rsize(cfg_car_rsize),
      .fill_req     (fill_req),
      .fill_word    (fill_word),
      .fill_hot     (fill_hot),
      .wr_busy      (wr_busy),
      .fill_gnt     (fill_gnt),
      .fill_ovr     (fill_ovr),
      .acq_req      (acq_req),
      .acq_word     (acq_word),
      .acq_hot      (acq_hot),
      .acq_gnt      (acq_gnt),
      .acq_ovr      (acq_ovr),
      .buf_rdata    (buf_rdata),
      .buf_nw       (buf_nw),
      .buf_filled   (buf_filled),
      .mark_valid   (mark_valid),
      .mark_count   (mark_count),
      .mark_missed  (mark_missed),
      .sf_time      (sf_time)
  );

  // WINDOW QUEUES
  wire                             pop_valid;
  wire [            DBD_CAR_W-1:0] pop_car;
  wire [             DBD_NCAR-1:0] head_valid;
  wire [DBD_NCAR*DET_WENTRY_W-1:0] head_entry;
  wire [  DBD_NCAR*DET_QCNT_W-1:0] queue_count;

  dbd_det_winq u_winq (
      .clk           (clk),
      .rst_n         (rst_n),
      .btp_win_valid (btp_win_valid),
      .btp_win_car   (btp_win_car),
      .btp_win_vno   (btp_win_vno),
      .btp_win_slot  (btp_win_slot),
      .btp_win_start (btp_win_start),
      .btp_win_len   (btp_win_len),
      .btp_win_mcmask(btp_win_mcmask),
      .btp_win_sfn   (btp_win_sfn),
      .cfg_car_en    (cfg_car_en),
      .pop_valid     (pop_valid),
      .pop_car       (pop_car),
      .head_valid    (head_valid),
      .head_entry    (head_entry),
      .queue_count   (queue_count),
      .det_evt0_valid(det_evt0_valid),
      .det_evt0_vno  (det_evt0_vno),
      .det_evt0_code (det_evt0_code)
  );

  // ACQUISITION
  wire [        DBD_NCAR-1:0] slot_full;
  wire                        slot_write;
  wire [       DBD_CAR_W-1:0] slot_car;
  wire [    DET_WENTRY_W-1:0] slot_entry;
  wire [    DBD_TIMING_W-1:0] slot_timing;
  wire [       DET_POS_W-1:0] slot_pos;
  wire                        acq_evt_req;
  wire [       DBD_VNO_W-1:0] acq_evt_vno;
  wire [       DBD_EVT_W-1:0] acq_evt_code;
  wire                        acq_evt_ack;
  wire                        corr_clear;
  wire                        corr_valid;
  wire [      DBD_SAMP_W-1:0] corr_i;
  wire [      DBD_SAMP_W-1:0] corr_q;
  wire [       DET_TAU_W-1:0] corr_tau;
  wire                        corr_last;
  wire [2*(DBD_UW_MAX-1)-1:0] coef_m;
  wire [      DBD_UW_MAX-2:0] coef_en;
  wire [        DBD_L0_W-1:0] corr_l0;
  wire                        hyp_valid;
  wire [       DET_TAU_W-1:0] hyp_tau;
  wire [         DET_G_W-1:0] hyp_g;
  wire                        hyp_pass;
  wire                        hyp_last;

  dbd_det_acq u_acq (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_car_en    (cfg_car_en),
      .cfg_car_uwsel (cfg_car_uwsel),
      .cfg_car_l0    (cfg_car_l0),
      .cfg_car_win   (cfg_car_win),
      .cfg_car_fdelay(cfg_car_fdelay),
      .cfg_car_rsize (cfg_car_rsize),
      .uw_table      (uw_table),
      .head_valid    (head_valid),
      .head_entry    (head_entry),
      .pop_valid     (pop_valid),
      .pop_car       (pop_car),
      .mark_valid    (mark_valid),
      .mark_count    (mark_count),
      .mark_missed   (mark_missed),
      .buf_nw        (buf_nw),
      .buf_filled    (buf_filled),
      .acq_req       (acq_req),
      .acq_car       (acq_car),
      .acq_word      (acq_word),
      .acq_hot       (acq_hot),
      .acq_gnt       (acq_gnt),
      .acq_ovr       (acq_ovr),
      .wr_busy       (wr_busy),
      .fill_req      (fill_req),
      .buf_rdata     (buf_rdata),
      .slot_full     (slot_full),
      .slot_write    (slot_write),
      .slot_car      (slot_car),
      .slot_entry    (slot_entry),
      .slot_timing   (slot_timing),
      .slot_pos      (slot_pos),
      .evt_req       (acq_evt_req),
      .evt_vno       (acq_evt_vno),
      .evt_code      (acq_evt_code),
      .evt_ack       (acq_evt_ack),
      .corr_clear    (corr_clear),
      .corr_valid    (corr_valid),
      .corr_i        (corr_i),
      .corr_q        (corr_q),
      .corr_tau      (corr_tau),
      .corr_last     (corr_last),
      .coef_m        (coef_m),
      .coef_en       (coef_en),
      .corr_l0       (corr_l0),
      .hyp_valid     (hyp_valid),
      .hyp_tau       (hyp_tau),
      .hyp_g         (hyp_g),
      .hyp_pass      (hyp_pass),
      .hyp_last      (hyp_last)
  );

  // CORRELATOR
  dbd_det_corr u_corr (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (corr_clear),
      .in_valid (corr_valid),
      .in_i     (corr_i),
      .in_q     (corr_q),
      .in_tau   (corr_tau),
      .in_last  (corr_last),
      .coef_m   (coef_m),
      .coef_en  (coef_en),
      .l0       (corr_l0),
      .eta      (cfg_det_eta),
      .out_valid(hyp_valid),
      .out_tau  (hyp_tau),
      .out_g    (hyp_g),
      .out_pass (hyp_pass),
      .out_last (hyp_last)
  );

  // SAMPLE WINDOWS
  wire [       DBD_NCAR*DBD_CNT_W-1:0] pos_int;
  wire [                 DBD_NCAR-1:0] active;
  wire [                 DBD_NCAR-1:0] win_flush;
  wire [                 DBD_NCAR-1:0] samp_ready;
  wire                                 samp_ovr_valid;
  wire [                DBD_CAR_W-1:0] samp_ovr_car;
  wire [DET_PICK_COPIES*DBD_CAR_W-1:0] pick_car;
  wire [           5*DET_SAMPLE_W-1:0] pick_samples;

  dbd_det_samp u_samp (
      .clk         (clk),
      .rst_n       (rst_n),
      .pos_int     (pos_int),
      .active      (active),
      .win_flush   (win_flush),
      .buf_nw      (buf_nw),
      .fill_req    (fill_req),
      .fill_car    (fill_car),
      .fill_word   (fill_word),
      .fill_hot    (fill_hot),
      .fill_gnt    (fill_gnt),
      .fill_ovr    (fill_ovr),
      .wr_busy     (wr_busy),
      .buf_rdata   (buf_rdata),
      .ready       (samp_ready),
      .ovr_valid   (samp_ovr_valid),
      .ovr_car     (samp_ovr_car),
      .pick_car    (pick_car),
      .pick_samples(pick_samples)
  );

  // CONTEXTS AND SCHEDULER
  wire [      DBD_NCAR*3-1:0] loop_rd_slot;
  wire [DBD_NCAR*DET_V_W-1:0] loop_rd_v;
  wire                        loop_clear_valid;
  wire [       DBD_CAR_W-1:0] loop_clear_car;
  wire                        retire_valid;
  wire [       DBD_CAR_W-1:0] retire_car;
  wire                        iss_valid;
  wire [       DBD_CAR_W-1:0] iss_car;
  wire [        DET_OP_W-1:0] iss_op;
  wire [      DBD_KIND_W-1:0] iss_kind;
  wire                        iss_last;
  wire [                 1:0] iss_tag;
  wire [       DET_BB_AW-1:0] iss_addr;
  wire                        iss_loop;
  wire [                 2:0] iss_slot;
  wire [        DET_MU_W-1:0] iss_mu;
  wire                        ctx_evt_req;
  wire [       DBD_VNO_W-1:0] ctx_evt_vno;
  wire [       DBD_EVT_W-1:0] ctx_evt_code;
  wire                        ctx_evt_ack;

  dbd_det_ctx u_ctx (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_car_en      (cfg_car_en),
      .cfg_car_uwsel   (cfg_car_uwsel),
      .cfg_car_l0      (cfg_car_l0),
      .uw_table        (uw_table),
      .lre_pre_cred    (lre_pre_cred),
      .lre_est_valid   (lre_est_valid),
      .lre_est_car     (lre_est_car),
      .hdr_free        (hdr_free),
      .hdr_res_valid   (hdr_res_valid),
      .hdr_res_car     (hdr_res_car),
      .hdr_res_pass    (hdr_res_pass),
      .hdr_res_mc      (hdr_res_mc),
      .sch_adm_valid   (sch_adm_valid),
      .sch_adm_car     (sch_adm_car),
      .sch_adm_grant   (sch_adm_grant),
      .trk_cred_valid  (trk_cred_valid),
      .trk_cred_car    (trk_cred_car),
      .slot_write      (slot_write),
      .slot_car        (slot_car),
      .slot_entry      (slot_entry),
      .slot_timing     (slot_timing),
      .slot_pos        (slot_pos),
      .slot_full       (slot_full),
      .sf_time         (sf_time),
      .pos_int         (pos_int),
      .active          (active),
      .win_flush       (win_flush),
      .samp_ready      (samp_ready),
      .samp_ovr_valid  (samp_ovr_valid),
      .samp_ovr_car    (samp_ovr_car),
      .pick_car        (pick_car),
      .loop_rd_slot    (loop_rd_slot),
      .loop_rd_v       (loop_rd_v),
      .loop_clear_valid(loop_clear_valid),
      .loop_clear_car  (loop_clear_car),
      .retire_valid    (retire_valid),
      .retire_car      (retire_car),
      .iss_valid       (iss_valid),
      .iss_car         (iss_car),
      .iss_op          (iss_op),
      .iss_kind        (iss_kind),
      .iss_last        (iss_last),
      .iss_tag         (iss_tag),
      .iss_addr        (iss_addr),
      .iss_loop        (iss_loop),
      .iss_slot        (iss_slot),
      .iss_mu          (iss_mu),
      .det_bst_valid   (det_bst_valid),
      .det_bst_car     (det_bst_car),
      .det_bst_vno     (det_bst_vno),
      .det_bst_slot    (det_bst_slot),
      .det_bst_len     (det_bst_len),
      .det_bst_mcmask  (det_bst_mcmask),
      .det_bst_l0      (det_bst_l0),
      .det_bst_timing  (det_bst_timing),
      .det_bst_sfn     (det_bst_sfn),
      .det_bst_sftime  (det_bst_sftime),
      .evt_req         (ctx_evt_req),
      .evt_vno         (ctx_evt_vno),
      .evt_code        (ctx_evt_code),
      .evt_ack         (ctx_evt_ack)
  );

  // INTERPOLATOR
  wire                  y_valid;
  wire [DBD_SAMP_W-1:0] y_i;
  wire [DBD_SAMP_W-1:0] y_q;
  wire [DBD_SAMP_W-1:0] h_i;
  wire [DBD_SAMP_W-1:0] h_q;

  dbd_det_interp u_interp (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (iss_valid && (iss_op == DET_OP_KEEP || iss_op == DET_OP_COMPUTE)),
      .in_samples(pick_samples),
      .in_mu     (iss_mu),
      .out_valid (y_valid),
      .out_y_i   (y_i),
      .out_y_q   (y_q),
      .out_h_i   (h_i),
      .out_h_q   (h_q)
  );

  // OUTPUT STAGE
  wire                 loop_valid;
  wire [DBD_CAR_W-1:0] loop_car;
  wire                 loop_on;
  wire [          2:0] loop_slot;

  dbd_det_sym u_sym (
      .clk          (clk),
      .rst_n        (rst_n),
      .iss_valid    (iss_valid),
      .iss_car      (iss_car),
      .iss_op       (iss_op),
      .iss_kind     (iss_kind),
      .iss_last     (iss_last),
      .iss_tag      (iss_tag),
      .iss_addr     (iss_addr),
      .iss_loop     (iss_loop),
      .iss_slot     (iss_slot),
      .y_i          (y_i),
      .y_q          (y_q),
      .retire_valid (retire_valid),
      .retire_car   (retire_car),
      .loop_valid   (loop_valid),
      .loop_car     (loop_car),
      .loop_on      (loop_on),
      .loop_slot    (loop_slot),
      .det_sym_valid(det_sym_valid),
      .det_sym_car  (det_sym_car),
      .det_sym_kind (det_sym_kind),
      .det_sym_last (det_sym_last),
      .det_sym_i    (det_sym_i),
      .det_sym_q    (det_sym_q),
      .det_sym_tag  (det_sym_tag)
  );

  // GARDNER LOOP
  dbd_det_gardner u_gardner (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_car_loop(cfg_car_loop),
      .in_valid    (loop_valid),
      .in_car      (loop_car),
      .in_loop     (loop_on),
      .in_slot     (loop_slot),
      .in_y_i      (y_i),
      .in_y_q      (y_q),
      .in_h_i      (h_i),
      .in_h_q      (h_q),
      .clear_valid (loop_clear_valid),
      .clear_car   (loop_clear_car),
      .rd_slot     (loop_rd_slot),
      .rd_v        (loop_rd_v)
  );

  // TABLE AND EVENTS
  dbd_det_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_write     (cfg_write),
      .cfg_det_valid (cfg_det_valid),
      .det_cfg_ready (det_cfg_ready),
      .det_cfg_rdata (det_cfg_rdata),
      .det_cfg_err   (det_cfg_err),
      .uw_table      (uw_table),
      .acq_evt_req   (acq_evt_req),
      .acq_evt_vno   (acq_evt_vno),
      .acq_evt_code  (acq_evt_code),
      .acq_evt_ack   (acq_evt_ack),
      .ctx_evt_req   (ctx_evt_req),
      .ctx_evt_vno   (ctx_evt_vno),
      .ctx_evt_code  (ctx_evt_code),
      .ctx_evt_ack   (ctx_evt_ack),
      .det_evt1_valid(det_evt1_valid),
      .det_evt1_vno  (det_evt1_vno),
      .det_evt1_code (det_evt1_code)
  );

endmodule
