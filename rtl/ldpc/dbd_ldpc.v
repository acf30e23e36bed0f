// Layered offset min-sum LDPC decoder, one 64 x 64 circulant per clock.
module dbd_ldpc (
    clk,
    rst_n,
    cfg_addr,
    cfg_wdata,
    cfg_write,
    cfg_ldpc_valid,
    ldpc_cfg_ready,
    ldpc_cfg_rdata,
    ldpc_cfg_err,
    ldpc_dir,
    hdr_adm_valid,
    sch_adm_ready,
    hdr_adm_mc,
    hdr_code_pend,
    sch_code_rel_valid,
    sch_code_rel_id,
    sch_dec_valid,
    ldpc_dec_ready,
    sch_dec_desc,
    sch_dec_dir,
    sch_dec_icap,
    ldpc_rd_req,
    sch_ldpc_rgnt,
    ldpc_rd_word,
    sch_ldpc_rvalid,
    sch_ldpc_rdata,
    ldpc_wr_req,
    sch_ldpc_wgnt,
    ldpc_wr_word,
    ldpc_wr_data,
    ldpc_done_valid,
    ldpc_done_desc,
    ldpc_done_iters,
    ldpc_done_clocks,
    ldpc_done_synd_ok,
    ldpc_done_crc_ok
);

  `include "dbd_defs.vh"
  `include "dbd_ldpc_defs.vh"

  input wire clk;
  input wire rst_n;
  // configuration bus
  input wire [DBD_CFG_AW-1:0] cfg_addr;
  input wire [31:0] cfg_wdata;
  input wire cfg_write;
  input wire cfg_ldpc_valid;
  output wire ldpc_cfg_ready;
  output wire [31:0] ldpc_cfg_rdata;
  output wire ldpc_cfg_err;
  output wire [DBD_NCODE*DBD_DIR_W-1:0] ldpc_dir;
  // code holders
  input wire hdr_adm_valid;
  input wire sch_adm_ready;
  input wire [DBD_MC_W-1:0] hdr_adm_mc;
  input wire [DBD_NCODE-1:0] hdr_code_pend;
  input wire sch_code_rel_valid;
  input wire [DBD_CODE_W-1:0] sch_code_rel_id;
  // dispatch
  input wire sch_dec_valid;
  output wire ldpc_dec_ready;
  input wire [DBD_DESC_W-1:0] sch_dec_desc;
  input wire [DBD_DIR_W-1:0] sch_dec_dir;
  input wire [DBD_ITER_W-1:0] sch_dec_icap;
  // LLR buffer
  output wire ldpc_rd_req;
  input wire sch_ldpc_rgnt;
  output wire [DBD_CW_WORD_W-1:0] ldpc_rd_word;
  input wire sch_ldpc_rvalid;
  input wire [DBD_WORD_W-1:0] sch_ldpc_rdata;
  output wire ldpc_wr_req;
  input wire sch_ldpc_wgnt;
  output wire [DBD_CW_WORD_W-1:0] ldpc_wr_word;
  output wire [DBD_WORD_W-1:0] ldpc_wr_data;
  // report
  output wire ldpc_done_valid;
  output wire [DBD_DESC_W-1:0] ldpc_done_desc;
  output wire [DBD_ITER_W-1:0] ldpc_done_iters;
  output wire [DBD_DCLK_W-1:0] ldpc_done_clocks;
  output wire ldpc_done_synd_ok;
  output wire ldpc_done_crc_ok;

  // CONFIGURATION AND MATRIX RAM
  wire fe_re;
  wire [DBD_MTX_AW-1:0] fe_addr;
  wire fe_gnt;
  wire [DBD_MTX_W-1:0] fe_rdata;

  dbd_ldpc_cfg u_cfg (
      .clk               (clk),
      .rst_n             (rst_n),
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
      .fe_re             (fe_re),
      .fe_addr           (fe_addr),
      .fe_gnt            (fe_gnt),
      .fe_rdata          (fe_rdata)
  );

  // CONTROL
  wire dec_start;
  wire dec_stop;
  wire dec_run;
  wire [DBD_MTX_AW-1:0] dec_base;
  wire [DBD_LAYERS_W-1:0] dec_layers;
  wire [LDPC_PASS_W-1:0] dec_last_pass;
  wire ld_we;
  wire [LDPC_COL_W-1:0] ld_col;
  wire [LDPC_LLR_ROW_W-1:0] ld_llr;
  wire pass_done;
  wire pass_zero;
  wire wb_act;
  wire wb_re;
  wire [LDPC_COL_W-1:0] wb_col;
  wire wb_bank;
  wire [LDPC_LANES-1:0] wb_data;

  dbd_ldpc_ctrl u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .sch_dec_valid    (sch_dec_valid),
      .ldpc_dec_ready   (ldpc_dec_ready),
      .sch_dec_desc     (sch_dec_desc),
      .sch_dec_dir      (sch_dec_dir),
      .sch_dec_icap     (sch_dec_icap),
      .ldpc_rd_req      (ldpc_rd_req),
      .sch_ldpc_rgnt    (sch_ldpc_rgnt),
      .ldpc_rd_word     (ldpc_rd_word),
      .sch_ldpc_rvalid  (sch_ldpc_rvalid),
      .sch_ldpc_rdata   (sch_ldpc_rdata),
      .ldpc_wr_req      (ldpc_wr_req),
      .sch_ldpc_wgnt    (sch_ldpc_wgnt),
      .ldpc_wr_word     (ldpc_wr_word),
      .ldpc_wr_data     (ldpc_wr_data),
      .ldpc_done_valid  (ldpc_done_valid),
      .ldpc_done_desc   (ldpc_done_desc),
      .ldpc_done_iters  (ldpc_done_iters),
      .ldpc_done_clocks (ldpc_done_clocks),
      .ldpc_done_synd_ok(ldpc_done_synd_ok),
      .ldpc_done_crc_ok (ldpc_done_crc_ok),
      .dec_start        (dec_start),
      .dec_stop         (dec_stop),
      .dec_run          (dec_run),
      .dec_base         (dec_base),
      .dec_layers       (dec_layers),
      .dec_last_pass    (dec_last_pass),
      .ld_we            (ld_we),
      .ld_col           (ld_col),
      .ld_llr           (ld_llr),
      .pass_done        (pass_done),
      .pass_zero        (pass_zero),
      .wb_act           (wb_act),
      .wb_re            (wb_re),
      .wb_col           (wb_col),
      .wb_bank          (wb_bank),
      .wb_data          (wb_data)
  );

  // MATRIX PREFETCH
  wire hd_valid;
  wire [LDPC_COL_W-1:0] hd_col;
  wire [LDPC_SHIFT_W-1:0] hd_shift;
  wire [LDPC_OFF_W-1:0] hd_off;
  wire hd_eol;
  wire hd_last;
  wire hd_pop;

  dbd_ldpc_fetch u_fetch (
      .clk       (clk),
      .rst_n     (rst_n),
      .dec_start (dec_start),
      .dec_stop  (dec_stop),
      .dec_base  (dec_base),
      .dec_layers(dec_layers),
      .fe_re     (fe_re),
      .fe_addr   (fe_addr),
      .fe_gnt    (fe_gnt),
      .fe_rdata  (fe_rdata),
      .hd_valid  (hd_valid),
      .hd_col    (hd_col),
      .hd_shift  (hd_shift),
      .hd_off    (hd_off),
      .hd_eol    (hd_eol),
      .hd_last   (hd_last),
      .hd_pop    (hd_pop)
  );

  // ISSUE AND REPLAY
  wire is_fire;
  wire [LDPC_COL_W-1:0] is_col;
  wire [LDPC_EDGE_AW-1:0] is_edge;
  wire is_chk_re;
  wire [LDPC_LAYER_AW-1:0] is_layer;
  wire is_bank;
  wire [LDPC_CTRL_COPIES-1:0] s1_valid_lane;
  wire [LDPC_CTRL_COPIES-1:0] s1_first_lane;
  wire [LDPC_CTRL_COPIES*LDPC_SHIFT_W-1:0] s1_shift_lane;
  wire [LDPC_CTRL_COPIES-1:0] s2_upd_lane;
  wire [LDPC_CTRL_COPIES-1:0] s2_first_lane;
  wire [LDPC_CTRL_COPIES-1:0] s2_zero_r_lane;
  wire [LDPC_CTRL_COPIES*LDPC_POS_W-1:0] s2_pos_lane;
  wire s1_valid;
  wire s1_first_occ;
  wire s1_synd;
  wire [LDPC_SHIFT_W-1:0] s1_shift;
  wire [LDPC_COL_W-1:0] s1_col;
  wire s1_bank;
  wire s2_valid;
  wire s2_upd;
  wire s2_first;
  wire s2_last;
  wire s2_first_pass;
  wire [LDPC_COL_W-1:0] s2_col;
  wire [LDPC_SHIFT_W-1:0] s2_shift;
  wire [LDPC_EDGE_AW-1:0] s2_edge;
  wire [LDPC_FIFO_AW-1:0] s2_fifo_addr;
  wire s3_valid;
  wire s3_last_pass;
  wire s3_chk_we;
  wire [LDPC_LAYER_AW-1:0] s3_layer;
  wire [LDPC_CTRL_COPIES*LDPC_BETA_W-1:0] s3_beta_lane;
  wire rp_re;
  wire [LDPC_FIFO_AW-1:0] rp_addr;
  wire rp_chk_re;
  wire [LDPC_LAYER_AW-1:0] rp_layer;
  wire [LDPC_CTRL_COPIES-1:0] rp1_valid;
  wire [LDPC_CTRL_COPIES-1:0] rp1_first;
  wire [LDPC_CTRL_COPIES*LDPC_POS_W-1:0] rp1_pos;
  wire wr_valid;
  wire [LDPC_COL_W-1:0] wr_col;
  wire raw_stall;
  wire dec_clear = dec_start | dec_stop;

  dbd_ldpc_issue u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .dec_clear     (dec_clear),
      .dec_run       (dec_run),
      .dec_layers    (dec_layers),
      .dec_last_pass (dec_last_pass),
      .hd_valid      (hd_valid),
      .hd_col        (hd_col),
      .hd_shift      (hd_shift),
      .hd_off        (hd_off),
      .hd_eol        (hd_eol),
      .hd_last       (hd_last),
      .hd_pop        (hd_pop),
      .is_fire       (is_fire),
      .is_col        (is_col),
      .is_edge       (is_edge),
      .is_chk_re     (is_chk_re),
      .is_layer      (is_layer),
      .is_bank       (is_bank),
      .s1_valid      (s1_valid),
      .s1_first_occ  (s1_first_occ),
      .s1_synd       (s1_synd),
      .s1_shift      (s1_shift),
      .s1_col        (s1_col),
      .s1_bank       (s1_bank),
      .s2_valid      (s2_valid),
      .s2_upd        (s2_upd),
      .s2_first      (s2_first),
      .s2_last       (s2_last),
      .s2_first_pass (s2_first_pass),
      .s1_valid_lane (s1_valid_lane),
      .s1_first_lane (s1_first_lane),
      .s1_shift_lane (s1_shift_lane),
      .s2_upd_lane   (s2_upd_lane),
      .s2_first_lane (s2_first_lane),
      .s2_zero_r_lane(s2_zero_r_lane),
      .s2_pos_lane   (s2_pos_lane),
      .s2_col        (s2_col),
      .s2_shift      (s2_shift),
      .s2_edge       (s2_edge),
      .s2_fifo_addr  (s2_fifo_addr),
      .s3_valid      (s3_valid),
      .s3_last_pass  (s3_last_pass),
      .s3_chk_we     (s3_chk_we),
      .s3_layer      (s3_layer),
      .s3_beta_lane  (s3_beta_lane),
      .rp_re         (rp_re),
      .rp_addr       (rp_addr),
      .rp_chk_re     (rp_chk_re),
      .rp_layer      (rp_layer),
      .rp1_valid     (rp1_valid),
      .rp1_first     (rp1_first),
      .rp1_pos       (rp1_pos),
      .wr_valid      (wr_valid),
      .wr_col        (wr_col),
      .raw_stall     (raw_stall)
  );

  // DATAPATH
  wire [LDPC_LANES-1:0] post_sign;

  dbd_ldpc_core u_core (
      .clk           (clk),
      .rst_n         (rst_n),
      .ld_we         (ld_we),
      .ld_col        (ld_col),
      .ld_llr        (ld_llr),
      .is_fire       (is_fire),
      .is_col        (is_col),
      .is_edge       (is_edge),
      .is_chk_re     (is_chk_re),
      .is_layer      (is_layer),
      .s1_valid_lane (s1_valid_lane),
      .s1_first_lane (s1_first_lane),
      .s1_shift_lane (s1_shift_lane),
      .s2_upd        (s2_upd & s2_valid),
      .s2_upd_lane   (s2_upd_lane),
      .s2_first_lane (s2_first_lane),
      .s2_zero_r_lane(s2_zero_r_lane),
      .s2_pos_lane   (s2_pos_lane),
      .s2_col        (s2_col),
      .s2_shift      (s2_shift),
      .s2_edge       (s2_edge),
      .s2_fifo_addr  (s2_fifo_addr),
      .s3_chk_we     (s3_chk_we),
      .s3_layer      (s3_layer),
      .s3_beta_lane  (s3_beta_lane),
      .rp_re         (rp_re),
      .rp_addr       (rp_addr),
      .rp_chk_re     (rp_chk_re),
      .rp_layer      (rp_layer),
      .rp1_valid     (rp1_valid),
      .rp1_first     (rp1_first),
      .rp1_pos       (rp1_pos),
      .post_sign     (post_sign),
      .wr_valid      (wr_valid),
      .wr_col        (wr_col)
  );

  // SYNDROME
  dbd_ldpc_synd u_synd (
      .clk          (clk),
      .rst_n        (rst_n),
      .ld_we        (ld_we),
      .ld_col       (ld_col),
      .ld_llr       (ld_llr),
      .is_fire      (is_fire),
      .is_col       (is_col),
      .is_bank      (is_bank),
      .s1_valid     (s1_valid),
      .s1_first_occ (s1_first_occ),
      .s1_synd      (s1_synd),
      .s1_shift     (s1_shift),
      .s1_col       (s1_col),
      .s1_bank      (s1_bank),
      .post_sign    (post_sign),
      .s2_valid     (s2_valid),
      .s2_first     (s2_first),
      .s2_last      (s2_last),
      .s2_first_pass(s2_first_pass),
      .s3_valid     (s3_valid),
      .s3_last_pass (s3_last_pass),
      .pass_done    (pass_done),
      .pass_zero    (pass_zero),
      .wb_act       (wb_act),
      .wb_re        (wb_re),
      .wb_col       (wb_col),
      .wb_bank      (wb_bank),
      .wb_data      (wb_data)
  );

endmodule
