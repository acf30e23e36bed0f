// Luise-Reggiannini frequency estimate and data-aided phase of one preamble buffer.
module dbd_lre_engine (
    clk,
    rst_n,
    start,
    start_l0,
    start_exp,
    busy,
    rd_en_a,
    rd_addr_a,
    rd_data_a,
    rd_en_b,
    rd_addr_b,
    rd_data_b,
    done,
    done_freq,
    done_phase
);

  `include "dbd_defs.vh"
  `include "dbd_lre_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [DBD_L0_W-1:0] start_l0;
  input wire [LRE_EXP_W-1:0] start_exp;
  output wire busy;
  output wire rd_en_a;
  output wire [LRE_BUF_AW-1:0] rd_addr_a;
  input wire [LRE_BUF_W-1:0] rd_data_a;
  output wire rd_en_b;
  output wire [LRE_BUF_AW-1:0] rd_addr_b;
  input wire [LRE_BUF_W-1:0] rd_data_b;
  output wire done;
  output wire [DBD_FREQ_W-1:0] done_freq;
  output wire [DBD_PHASE_W-1:0] done_phase;

  // SEQUENCER AND READS
  wire [DBD_L0_W-1:0] l0;
  wire [LRE_N_W-1:0] lags;
  wire idle;
  wire signed [LRE_WQ_W-1:0] za_re;
  wire signed [LRE_WQ_W-1:0] za_im;
  wire signed [LRE_WQ_W-1:0] zb_re;
  wire signed [LRE_WQ_W-1:0] zb_im;
  wire signed [LRE_WQ_W-1:0] norm_b_re;
  wire signed [LRE_WQ_W-1:0] norm_b_im;
  wire c1_valid;
  wire [DBD_L0_W-1:0] c1_step;
  wire [DBD_L0_W-1:0] c1_m0;
  wire c4_valid;
  wire c4_first;
  wire c5_valid;
  wire c5_first;
  wire c5_last;
  wire [DBD_L0_W-1:0] c5_m0;
  wire c6_valid;
  wire c6_last;
  wire weigh_busy;
  wire [LRE_SUM_W-1:0] sum_re;
  wire [LRE_SUM_W-1:0] sum_im;
  wire phase_load;
  wire phase_advance;
  wire [DBD_FREQ_W-1:0] phase_freq;
  wire p6_valid;
  wire p7_valid;
  wire [LRE_PSUM_W-1:0] psum_re;
  wire [LRE_PSUM_W-1:0] psum_im;

  dbd_lre_ctrl u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .start_l0     (start_l0),
      .start_exp    (start_exp),
      .busy         (busy),
      .rd_en_a      (rd_en_a),
      .rd_addr_a    (rd_addr_a),
      .rd_data_a    (rd_data_a),
      .rd_en_b      (rd_en_b),
      .rd_addr_b    (rd_addr_b),
      .rd_data_b    (rd_data_b),
      .done         (done),
      .done_freq    (done_freq),
      .done_phase   (done_phase),
      .l0           (l0),
      .lags         (lags),
      .idle         (idle),
      .za_re        (za_re),
      .za_im        (za_im),
      .zb_re        (zb_re),
      .zb_im        (zb_im),
      .norm_b_re    (norm_b_re),
      .norm_b_im    (norm_b_im),
      .c1_valid     (c1_valid),
      .c1_step      (c1_step),
      .c1_m0        (c1_m0),
      .c4_valid     (c4_valid),
      .c4_first     (c4_first),
      .c5_valid     (c5_valid),
      .c5_first     (c5_first),
      .c5_last      (c5_last),
      .c5_m0        (c5_m0),
      .c6_valid     (c6_valid),
      .c6_last      (c6_last),
      .weigh_busy   (weigh_busy),
      .sum_re       (sum_re),
      .sum_im       (sum_im),
      .phase_load   (phase_load),
      .phase_advance(phase_advance),
      .phase_freq   (phase_freq),
      .p6_valid     (p6_valid),
      .p7_valid     (p7_valid),
      .psum_re      (psum_re),
      .psum_im      (psum_im)
  );

  // CORRELATOR
  wire [DBD_L0_W-1:0] hold_m0;
  wire [LRE_LANES*LRE_LANE_W-1:0] hold_re;
  wire [LRE_LANES*LRE_LANE_W-1:0] hold_im;

  dbd_lre_corr u_corr (
      .clk     (clk),
      .lags    (lags),
      .a_re    (za_re),
      .a_im    (za_im),
      .b_re    (norm_b_re),
      .b_im    (norm_b_im),
      .c1_valid(c1_valid),
      .c1_step (c1_step),
      .c1_m0   (c1_m0),
      .c4_valid(c4_valid),
      .c4_first(c4_first),
      .c5_valid(c5_valid),
      .c5_first(c5_first),
      .c5_last (c5_last),
      .c5_m0   (c5_m0),
      .c6_valid(c6_valid),
      .c6_last (c6_last),
      .hold_m0 (hold_m0),
      .hold_re (hold_re),
      .hold_im (hold_im)
  );

  // WEIGHTING
  dbd_lre_weigh u_weigh (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (idle),
      .start  (c6_valid && c6_last),
      .l0     (l0),
      .lags   (lags),
      .hold_m0(hold_m0),
      .hold_re(hold_re),
      .hold_im(hold_im),
      .busy   (weigh_busy),
      .sum_re (sum_re),
      .sum_im (sum_im)
  );

  // PHASE PASS
  dbd_lre_phase u_phase (
      .clk     (clk),
      .clear   (idle),
      .load    (phase_load),
      .advance (phase_advance),
      .freq    (phase_freq),
      .even_re (za_re),
      .even_im (za_im),
      .odd_re  (zb_re),
      .odd_im  (zb_im),
      .p6_valid(p6_valid),
      .p7_valid(p7_valid),
      .psum_re (psum_re),
      .psum_im (psum_im)
  );

endmodule
