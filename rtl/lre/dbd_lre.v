// Frequency and phase estimator with per-carrier derotator, shared by all carriers.
module dbd_lre (
    clk,
    rst_n,
    det_sym_valid,
    det_sym_car,
    det_sym_kind,
    det_sym_last,
    det_sym_i,
    det_sym_q,
    det_sym_tag,
    lre_pre_cred,
    lre_est_valid,
    lre_est_car,
    lre_est_freq,
    lre_est_phase,
    lre_sym_valid,
    lre_sym_car,
    lre_sym_kind,
    lre_sym_last,
    lre_sym_i,
    lre_sym_q,
    lre_sym_tag
);

  `include "dbd_defs.vh"
  `include "dbd_lre_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire det_sym_valid;
  input wire [DBD_CAR_W-1:0] det_sym_car;
  input wire [DBD_KIND_W-1:0] det_sym_kind;
  input wire det_sym_last;
  input wire [DBD_SAMP_W-1:0] det_sym_i;
  input wire [DBD_SAMP_W-1:0] det_sym_q;
  input wire [1:0] det_sym_tag;
  output wire lre_pre_cred;
  output wire lre_est_valid;
  output wire [DBD_CAR_W-1:0] lre_est_car;
  output wire [DBD_FREQ_W-1:0] lre_est_freq;
  output wire [DBD_PHASE_W-1:0] lre_est_phase;
  output wire lre_sym_valid;
  output wire [DBD_CAR_W-1:0] lre_sym_car;
  output wire [DBD_KIND_W-1:0] lre_sym_kind;
  output wire lre_sym_last;
  output wire [DBD_SAMP_W-1:0] lre_sym_i;
  output wire [DBD_SAMP_W-1:0] lre_sym_q;
  output wire [1:0] lre_sym_tag;

  // BUFFERS AND QUEUE
  wire engine_start;
  wire [DBD_L0_W-1:0] engine_l0;
  wire [LRE_EXP_W-1:0] engine_exp;
  wire engine_busy;
  wire engine_re_a;
  wire [LRE_BUF_AW-1:0] engine_addr_a;
  wire [LRE_BUF_W-1:0] engine_rdata_a;
  wire engine_re_b;
  wire [LRE_BUF_AW-1:0] engine_addr_b;
  wire [LRE_BUF_W-1:0] engine_rdata_b;
  wire engine_done;
  wire [DBD_FREQ_W-1:0] engine_freq;
  wire [DBD_PHASE_W-1:0] engine_phase;
  wire merge_valid;
  wire merge_load;
  wire [DBD_CAR_W-1:0] merge_car;
  wire [DBD_KIND_W-1:0] merge_kind;
  wire merge_last;
  wire [DBD_SAMP_W-1:0] merge_i;
  wire [DBD_SAMP_W-1:0] merge_q;
  wire [1:0] merge_tag;
  wire [DBD_PHASE_W-1:0] merge_phase;
  wire [DBD_FREQ_W-1:0] merge_step;

  dbd_lre_buf u_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .det_sym_valid (det_sym_valid),
      .det_sym_car   (det_sym_car),
      .det_sym_kind  (det_sym_kind),
      .det_sym_last  (det_sym_last),
      .det_sym_i     (det_sym_i),
      .det_sym_q     (det_sym_q),
      .det_sym_tag   (det_sym_tag),
      .lre_pre_cred  (lre_pre_cred),
      .lre_est_valid (lre_est_valid),
      .lre_est_car   (lre_est_car),
      .lre_est_freq  (lre_est_freq),
      .lre_est_phase (lre_est_phase),
      .engine_start  (engine_start),
      .engine_l0     (engine_l0),
      .engine_exp    (engine_exp),
      .engine_busy   (engine_busy),
      .engine_re_a   (engine_re_a),
      .engine_addr_a (engine_addr_a),
      .engine_rdata_a(engine_rdata_a),
      .engine_re_b   (engine_re_b),
      .engine_addr_b (engine_addr_b),
      .engine_rdata_b(engine_rdata_b),
      .engine_done   (engine_done),
      .engine_freq   (engine_freq),
      .engine_phase  (engine_phase),
      .merge_valid   (merge_valid),
      .merge_load    (merge_load),
      .merge_car     (merge_car),
      .merge_kind    (merge_kind),
      .merge_last    (merge_last),
      .merge_i       (merge_i),
      .merge_q       (merge_q),
      .merge_tag     (merge_tag),
      .merge_phase   (merge_phase),
      .merge_step    (merge_step)
  );

  // ENGINE
  dbd_lre_engine u_engine (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (engine_start),
      .start_l0  (engine_l0),
      .start_exp (engine_exp),
      .busy      (engine_busy),
      .rd_en_a   (engine_re_a),
      .rd_addr_a (engine_addr_a),
      .rd_data_a (engine_rdata_a),
      .rd_en_b   (engine_re_b),
      .rd_addr_b (engine_addr_b),
      .rd_data_b (engine_rdata_b),
      .done      (engine_done),
      .done_freq (engine_freq),
      .done_phase(engine_phase)
  );

  // DEROTATOR
  dbd_lre_derot u_derot (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (merge_valid),
      .in_car       (merge_car),
      .in_kind      (merge_kind),
      .in_last      (merge_last),
      .in_i         ($signed(merge_i)),
      .in_q         ($signed(merge_q)),
      .in_tag       (merge_tag),
      .in_load      (merge_load),
      .in_phase     (merge_phase),
      .in_step      (merge_step),
      .lre_sym_valid(lre_sym_valid),
      .lre_sym_car  (lre_sym_car),
      .lre_sym_kind (lre_sym_kind),
      .lre_sym_last (lre_sym_last),
      .lre_sym_i    (lre_sym_i),
      .lre_sym_q    (lre_sym_q),
      .lre_sym_tag  (lre_sym_tag)
  );

endmodule
