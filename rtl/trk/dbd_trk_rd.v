// Reader of the tracker: queues and jobs, burst state, header correlation and estimate requests.
module dbd_trk_rd (
    clk,
    rst_n,
    unit_push_valid,
    unit_push_car,
    unit_push_entry,
    pilot_push_valid,
    pilot_push_car,
    pilot_push_data,
    result_push_valid,
    result_push_car,
    result_push_data,
    dmp_seg_ready,
    store_re,
    store_raddr,
    store_rdata,
    trk_cred_valid,
    trk_cred_car,
    est_in_valid,
    est_in_hdr,
    est_in_car,
    est_in_x,
    est_in_y,
    est_in_code,
    est_in_none,
    est_late_hdr,
    est_late_car,
    est_late_msum,
    est_late_qsum,
    est_late_psum,
    est_late_nsum,
    est_late_ksum,
    est_out_valid,
    est_out_hdr,
    est_out_car,
    est_out_phase,
    est_out_gain,
    est_out_shift,
    est_out_scale,
    est_out_qsum,
    rot_valid,
    rot_car,
    rot_index,
    rot_first,
    rot_last,
    rot_i,
    rot_q,
    rot_anchor,
    rot_delta,
    rot_gain,
    rot_shift,
    rot_scale,
    rot_mc,
    unit_count,
    result_count
);

  `include "dbd_defs.vh"
  `include "dbd_trk_defs.vh"

  localparam PILOT_W = TRK_PHASE_W + TRK_PIL_MAG_W + TRK_PIL_E_W;
  localparam RESULT_W = 32 + DBD_MC_W + TRK_MAG_W + TRK_PRE_E_W + TRK_PRE_N_W;
  localparam STEP_W = 7;

  input wire clk;
  input wire rst_n;
  input wire unit_push_valid;
  input wire [DBD_CAR_W-1:0] unit_push_car;
  input wire [TRK_UNIT_W-1:0] unit_push_entry;
  input wire pilot_push_valid;
  input wire [DBD_CAR_W-1:0] pilot_push_car;
  input wire [PILOT_W-1:0] pilot_push_data;
  input wire result_push_valid;
  input wire [DBD_CAR_W-1:0] result_push_car;
  input wire [RESULT_W-1:0] result_push_data;
  input wire dmp_seg_ready;
  output wire store_re;
  output wire [TRK_STORE_AW-1:0] store_raddr;
  input wire [TRK_STORE_W-1:0] store_rdata;
  output wire trk_cred_valid;
  output wire [DBD_CAR_W-1:0] trk_cred_car;
  output wire est_in_valid;
  output wire est_in_hdr;
  output wire [DBD_CAR_W-1:0] est_in_car;
  output signed [TRK_C_W-1:0] est_in_x;
  output signed [TRK_C_W-1:0] est_in_y;
  output wire [DBD_END_W-1:0] est_in_code;
  output wire est_in_none;
  input wire est_late_hdr;
  input wire [DBD_CAR_W-1:0] est_late_car;
  output wire [TRK_MSUM_W-1:0] est_late_msum;
  output wire [TRK_QSUM_W-1:0] est_late_qsum;
  output wire [TRK_PSUM_W-1:0] est_late_psum;
  output wire [TRK_NSUM_W-1:0] est_late_nsum;
  output wire [TRK_KSUM_W-1:0] est_late_ksum;
  input wire est_out_valid;
  input wire est_out_hdr;
  input wire [DBD_CAR_W-1:0] est_out_car;
  input wire [TRK_PHASE_W-1:0] est_out_phase;
  input wire [TRK_GAIN_W-1:0] est_out_gain;
  input wire [TRK_SHIFT_W-1:0] est_out_shift;
  input wire [DBD_SCALE_W-1:0] est_out_scale;
  input wire [TRK_QSUM_W-1:0] est_out_qsum;
  output wire rot_valid;
  output wire [DBD_CAR_W-1:0] rot_car;
  output wire [5:0] rot_index;
  output wire rot_first;
  output wire rot_last;
  output wire [DBD_SAMP_W-1:0] rot_i;
  output wire [DBD_SAMP_W-1:0] rot_q;
  output wire [TRK_PHASE_W-1:0] rot_anchor;
  output wire [TRK_PHASE_W-1:0] rot_delta;
  output wire [TRK_GAIN_W-1:0] rot_gain;
  output wire [TRK_SHIFT_W-1:0] rot_shift;
  output wire [DBD_SCALE_W-1:0] rot_scale;
  output wire [DBD_MC_W-1:0] rot_mc;
  output wire [DBD_NCAR*5-1:0] unit_count;
  output wire [DBD_NCAR*3-1:0] result_count;

  // QUEUES AND JOBS
  wire [RESULT_W-1:0] result_rdata;
  wire [PILOT_W-1:0] pilot_rdata;
  wire busy;
  wire reading;
  wire job_done;
  wire [1:0] job_type;
  wire [DBD_CAR_W-1:0] job_car;
  wire [STEP_W-1:0] job_step;
  wire [DBD_END_W-1:0] job_code;
  wire job_none;

  dbd_trk_rd_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .unit_push_valid(unit_push_valid),
      .unit_push_car(unit_push_car),
      .unit_push_entry(unit_push_entry),
      .pilot_push_valid(pilot_push_valid),
      .pilot_push_car(pilot_push_car),
      .pilot_push_data(pilot_push_data),
      .result_push_valid(result_push_valid),
      .result_push_car(result_push_car),
      .result_push_data(result_push_data),
      .dmp_seg_ready(dmp_seg_ready),
      .est_out_valid(est_out_valid),
      .est_out_hdr(est_out_hdr),
      .est_out_car(est_out_car),
      .store_re(store_re),
      .store_raddr(store_raddr),
      .trk_cred_valid(trk_cred_valid),
      .trk_cred_car(trk_cred_car),
      .result_rdata(result_rdata),
      .pilot_rdata(pilot_rdata),
      .busy(busy),
      .reading(reading),
      .job_done(job_done),
      .job_type(job_type),
      .job_car(job_car),
      .job_step(job_step),
      .job_code(job_code),
      .job_none(job_none),
      .unit_count(unit_count),
      .result_count(result_count)
  );

  // BURST STATE AND SEGMENTS
  wire [DBD_NCAR*TRK_QSUM_W-1:0] burst_qsum;
  wire [DBD_NCAR*TRK_PSUM_W-1:0] burst_psum;
  wire [DBD_NCAR*TRK_NSUM_W-1:0] burst_nsum;
  wire [DBD_NCAR*TRK_KSUM_W-1:0] burst_ksum;
  wire [TRK_PSUM_W-1:0] hdr_psum;
  wire [TRK_NSUM_W-1:0] hdr_nsum;
  wire [DBD_MC_W-1:0] hdr_mc;

  dbd_trk_rd_burst u_burst (
      .clk(clk),
      .rst_n(rst_n),
      .busy(busy),
      .reading(reading),
      .job_type(job_type),
      .job_car(job_car),
      .job_step(job_step),
      .pilot_rdata(pilot_rdata),
      .store_rdata(store_rdata),
      .est_out_valid(est_out_valid),
      .est_out_hdr(est_out_hdr),
      .est_out_car(est_out_car),
      .est_out_phase(est_out_phase),
      .est_out_gain(est_out_gain),
      .est_out_shift(est_out_shift),
      .est_out_scale(est_out_scale),
      .est_out_qsum(est_out_qsum),
      .hdr_psum(hdr_psum),
      .hdr_nsum(hdr_nsum),
      .hdr_mc(hdr_mc),
      .rot_valid(rot_valid),
      .rot_car(rot_car),
      .rot_index(rot_index),
      .rot_first(rot_first),
      .rot_last(rot_last),
      .rot_i(rot_i),
      .rot_q(rot_q),
      .rot_anchor(rot_anchor),
      .rot_delta(rot_delta),
      .rot_gain(rot_gain),
      .rot_shift(rot_shift),
      .rot_scale(rot_scale),
      .rot_mc(rot_mc),
      .burst_qsum(burst_qsum),
      .burst_psum(burst_psum),
      .burst_nsum(burst_nsum),
      .burst_ksum(burst_ksum)
  );

  // HEADER CORRELATION
  wire [DBD_MC_W-1:0] job_mc;
  wire [TRK_MAG_W-1:0] job_pre_mag;
  wire [TRK_PRE_E_W-1:0] job_pre_energy;
  wire [TRK_PRE_N_W-1:0] job_pre_count;
  wire [TRK_C_W-1:0] hdr_x_total;
  wire [TRK_C_W-1:0] hdr_y_total;
  wire [TRK_HDR_E_W-1:0] hdr_e_total;

  dbd_trk_rd_hdr u_hdr (
      .clk(clk),
      .rst_n(rst_n),
      .busy(busy),
      .reading(reading),
      .job_type(job_type),
      .job_step(job_step),
      .result_rdata(result_rdata),
      .store_rdata(store_rdata),
      .job_mc(job_mc),
      .job_pre_mag(job_pre_mag),
      .job_pre_energy(job_pre_energy),
      .job_pre_count(job_pre_count),
      .hdr_x_total(hdr_x_total),
      .hdr_y_total(hdr_y_total),
      .hdr_e_total(hdr_e_total)
  );

  // ESTIMATE REQUESTS
  dbd_trk_rd_req u_req (
      .clk(clk),
      .rst_n(rst_n),
      .job_done(job_done),
      .job_type(job_type),
      .job_car(job_car),
      .job_code(job_code),
      .job_none(job_none),
      .job_mc(job_mc),
      .job_pre_mag(job_pre_mag),
      .job_pre_energy(job_pre_energy),
      .job_pre_count(job_pre_count),
      .hdr_x_total(hdr_x_total),
      .hdr_y_total(hdr_y_total),
      .hdr_e_total(hdr_e_total),
      .burst_qsum(burst_qsum),
      .burst_psum(burst_psum),
      .burst_nsum(burst_nsum),
      .burst_ksum(burst_ksum),
      .est_in_valid(est_in_valid),
      .est_in_hdr(est_in_hdr),
      .est_in_car(est_in_car),
      .est_in_x(est_in_x),
      .est_in_y(est_in_y),
      .est_in_code(est_in_code),
      .est_in_none(est_in_none),
      .est_late_hdr(est_late_hdr),
      .est_late_car(est_late_car),
      .est_late_msum(est_late_msum),
      .est_late_qsum(est_late_qsum),
      .est_late_psum(est_late_psum),
      .est_late_nsum(est_late_nsum),
      .est_late_ksum(est_late_ksum),
      .hdr_psum(hdr_psum),
      .hdr_nsum(hdr_nsum),
      .hdr_mc(hdr_mc)
  );

endmodule
