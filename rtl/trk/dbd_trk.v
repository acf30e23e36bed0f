// Pilot-aided phase tracker and Es/N0 estimator, shared by all carriers.
module dbd_trk (
    clk,
    rst_n,
    lre_sym_valid,
    lre_sym_car,
    lre_sym_kind,
    lre_sym_last,
    lre_sym_i,
    lre_sym_q,
    lre_sym_tag,
    hdr_res_valid,
    hdr_res_car,
    hdr_res_pass,
    hdr_res_bits,
    hdr_res_mc,
    trk_cred_valid,
    trk_cred_car,
    dmp_seg_ready,
    trk_seg_valid,
    trk_seg_car,
    trk_seg_first,
    trk_seg_last,
    trk_seg_i,
    trk_seg_q,
    trk_seg_mc,
    trk_seg_scale,
    trk_bend_valid,
    trk_bend_car,
    trk_bend_code,
    trk_bend_esno
);

  `include "dbd_defs.vh"
  `include "dbd_trk_defs.vh"

  localparam EV_TAG_W = 2 + DBD_CAR_W + TRK_PRE_E_W + TRK_PRE_N_W + DBD_END_W + TRK_PART_W;
  localparam PILOT_W = TRK_PHASE_W + TRK_PIL_MAG_W + TRK_PIL_E_W;
  localparam RESULT_W = 32 + DBD_MC_W + TRK_MAG_W + TRK_PRE_E_W + TRK_PRE_N_W;

  input wire clk;
  input wire rst_n;
  input wire lre_sym_valid;
  input wire [DBD_CAR_W-1:0] lre_sym_car;
  input wire [DBD_KIND_W-1:0] lre_sym_kind;
  input wire lre_sym_last;
  input wire [DBD_SAMP_W-1:0] lre_sym_i;
  input wire [DBD_SAMP_W-1:0] lre_sym_q;
  input wire [1:0] lre_sym_tag;
  input wire hdr_res_valid;
  input wire [DBD_CAR_W-1:0] hdr_res_car;
  input wire hdr_res_pass;
  input wire [31:0] hdr_res_bits;
  input wire [DBD_MC_W-1:0] hdr_res_mc;
  output wire trk_cred_valid;
  output wire [DBD_CAR_W-1:0] trk_cred_car;
  input wire dmp_seg_ready;
  output wire trk_seg_valid;
  output wire [DBD_CAR_W-1:0] trk_seg_car;
  output wire trk_seg_first;
  output wire trk_seg_last;
  output wire [DBD_SAMP_W-1:0] trk_seg_i;
  output wire [DBD_SAMP_W-1:0] trk_seg_q;
  output wire [DBD_MC_W-1:0] trk_seg_mc;
  output wire [DBD_SCALE_W-1:0] trk_seg_scale;
  output wire trk_bend_valid;
  output wire [DBD_CAR_W-1:0] trk_bend_car;
  output wire [DBD_END_W-1:0] trk_bend_code;
  output wire [DBD_ESNO_W-1:0] trk_bend_esno;

  // WRITE SIDE
  wire store_we;
  wire [TRK_STORE_AW-1:0] store_waddr;
  wire [TRK_STORE_W-1:0] store_wdata;
  wire ev_valid;
  wire [1:0] ev_type;
  wire [DBD_CAR_W-1:0] ev_car;
  wire signed [TRK_C_W-1:0] ev_x;
  wire signed [TRK_C_W-1:0] ev_y;
  wire [TRK_PRE_E_W-1:0] ev_energy;
  wire [TRK_PRE_N_W-1:0] ev_count;
  wire [DBD_END_W-1:0] ev_code;
  wire [TRK_PART_W-1:0] ev_partial;

  dbd_trk_wr u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .lre_sym_valid(lre_sym_valid),
      .lre_sym_car(lre_sym_car),
      .lre_sym_kind(lre_sym_kind),
      .lre_sym_last(lre_sym_last),
      .lre_sym_i(lre_sym_i),
      .lre_sym_q(lre_sym_q),
      .lre_sym_tag(lre_sym_tag),
      .store_we(store_we),
      .store_waddr(store_waddr),
      .store_wdata(store_wdata),
      .ev_valid(ev_valid),
      .ev_type(ev_type),
      .ev_car(ev_car),
      .ev_x(ev_x),
      .ev_y(ev_y),
      .ev_energy(ev_energy),
      .ev_count(ev_count),
      .ev_code(ev_code),
      .ev_partial(ev_partial)
  );

  // SYMBOL STORE AND RESULTS
  wire store_re;
  wire [TRK_STORE_AW-1:0] store_raddr;
  wire [TRK_STORE_W-1:0] store_rdata;
  wire blk_valid;
  wire [TRK_PHASE_W-1:0] blk_phase;
  wire [TRK_MAG_W-1:0] blk_mag;
  wire [EV_TAG_W-1:0] blk_tag;
  wire [DBD_CAR_W-1:0] push_car;
  wire unit_push_valid;
  wire [TRK_UNIT_W-1:0] unit_push_entry;
  wire pilot_push_valid;
  wire [PILOT_W-1:0] pilot_push_data;
  wire [RESULT_W-1:0] result_push_data;
  wire est_out_valid;
  wire est_out_hdr;
  wire [DBD_CAR_W-1:0] est_out_car;
  wire [DBD_END_W-1:0] est_out_code;
  wire [DBD_ESNO_W-1:0] est_out_esno;

  dbd_trk_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .store_we(store_we),
      .store_waddr(store_waddr),
      .store_wdata(store_wdata),
      .store_re(store_re),
      .store_raddr(store_raddr),
      .store_rdata(store_rdata),
      .blk_valid(blk_valid),
      .blk_phase(blk_phase),
      .blk_mag(blk_mag),
      .blk_tag(blk_tag),
      .hdr_res_car(hdr_res_car),
      .hdr_res_bits(hdr_res_bits),
      .hdr_res_mc(hdr_res_mc),
      .push_car(push_car),
      .unit_push_valid(unit_push_valid),
      .unit_push_entry(unit_push_entry),
      .pilot_push_valid(pilot_push_valid),
      .pilot_push_data(pilot_push_data),
      .result_push_data(result_push_data),
      .est_out_valid(est_out_valid),
      .est_out_hdr(est_out_hdr),
      .est_out_car(est_out_car),
      .est_out_code(est_out_code),
      .est_out_esno(est_out_esno),
      .trk_bend_valid(trk_bend_valid),
      .trk_bend_car(trk_bend_car),
      .trk_bend_code(trk_bend_code),
      .trk_bend_esno(trk_bend_esno)
  );

  // BLOCK MEASUREMENT
  // Every unit event goes through the CORDIC, so units reach their queue in stream order.
  dbd_trk_cordic #(
      .TAG_W(EV_TAG_W)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ev_valid),
      .in_x($unsigned(ev_x)),
      .in_y($unsigned(ev_y)),
      .in_tag({ev_type, ev_car, ev_energy, ev_count, ev_code, ev_partial}),
      .out_valid(blk_valid),
      .out_phase(blk_phase),
      .out_mag(blk_mag),
      .out_tag(blk_tag)
  );

  // READER
  wire est_in_valid;
  wire est_in_hdr;
  wire [DBD_CAR_W-1:0] est_in_car;
  wire signed [TRK_C_W-1:0] est_in_x;
  wire signed [TRK_C_W-1:0] est_in_y;
  wire [DBD_END_W-1:0] est_in_code;
  wire est_in_none;
  wire est_late_hdr;
  wire [DBD_CAR_W-1:0] est_late_car;
  wire [TRK_MSUM_W-1:0] est_late_msum;
  wire [TRK_QSUM_W-1:0] est_late_qsum;
  wire [TRK_PSUM_W-1:0] est_late_psum;
  wire [TRK_NSUM_W-1:0] est_late_nsum;
  wire [TRK_KSUM_W-1:0] est_late_ksum;
  wire [TRK_PHASE_W-1:0] est_out_phase;
  wire [TRK_GAIN_W-1:0] est_out_gain;
  wire [TRK_SHIFT_W-1:0] est_out_shift;
  wire [DBD_SCALE_W-1:0] est_out_scale;
  wire [TRK_QSUM_W-1:0] est_out_qsum;
  wire rot_valid;
  wire [DBD_CAR_W-1:0] rot_car;
  wire [5:0] rot_index;
  wire rot_first;
  wire rot_last;
  wire [DBD_SAMP_W-1:0] rot_i;
  wire [DBD_SAMP_W-1:0] rot_q;
  wire [TRK_PHASE_W-1:0] rot_anchor;
  wire [TRK_PHASE_W-1:0] rot_delta;
  wire [TRK_GAIN_W-1:0] rot_gain;
  wire [TRK_SHIFT_W-1:0] rot_shift;
  wire [DBD_SCALE_W-1:0] rot_scale;
  wire [DBD_MC_W-1:0] rot_mc;
  wire [DBD_NCAR*5-1:0] unit_count;
  wire [DBD_NCAR*3-1:0] result_count;

  dbd_trk_rd u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .unit_push_valid(unit_push_valid),
      .unit_push_car(push_car),
      .unit_push_entry(unit_push_entry),
      .pilot_push_valid(pilot_push_valid),
      .pilot_push_car(push_car),
      .pilot_push_data(pilot_push_data),
      .result_push_valid(hdr_res_valid),
      .result_push_car(hdr_res_car),
      .result_push_data(result_push_data),
      .dmp_seg_ready(dmp_seg_ready),
      .store_re(store_re),
      .store_raddr(store_raddr),
      .store_rdata(store_rdata),
      .trk_cred_valid(trk_cred_valid),
      .trk_cred_car(trk_cred_car),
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
      .est_out_valid(est_out_valid),
      .est_out_hdr(est_out_hdr),
      .est_out_car(est_out_car),
      .est_out_phase(est_out_phase),
      .est_out_gain(est_out_gain),
      .est_out_shift(est_out_shift),
      .est_out_scale(est_out_scale),
      .est_out_qsum(est_out_qsum),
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
      .unit_count(unit_count),
      .result_count(result_count)
  );

  // ESTIMATES
  dbd_trk_est u_est (
      .clk(clk),
      .rst_n(rst_n),
      .est_in_valid(est_in_valid),
      .est_in_hdr(est_in_hdr),
      .est_in_car(est_in_car),
      .est_in_x($unsigned(est_in_x)),
      .est_in_y($unsigned(est_in_y)),
      .est_in_code(est_in_code),
      .est_in_none(est_in_none),
      .est_late_hdr(est_late_hdr),
      .est_late_car(est_late_car),
      .est_late_msum(est_late_msum),
      .est_late_qsum(est_late_qsum),
      .est_late_psum(est_late_psum),
      .est_late_nsum(est_late_nsum),
      .est_late_ksum(est_late_ksum),
      .est_out_valid(est_out_valid),
      .est_out_hdr(est_out_hdr),
      .est_out_car(est_out_car),
      .est_out_phase(est_out_phase),
      .est_out_gain(est_out_gain),
      .est_out_shift(est_out_shift),
      .est_out_scale(est_out_scale),
      .est_out_esno(est_out_esno),
      .est_out_qsum(est_out_qsum),
      .est_out_code(est_out_code)
  );

  // SEGMENT PATH
  dbd_trk_rot u_rot (
      .clk(clk),
      .rst_n(rst_n),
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
      .trk_seg_valid(trk_seg_valid),
      .trk_seg_car(trk_seg_car),
      .trk_seg_first(trk_seg_first),
      .trk_seg_last(trk_seg_last),
      .trk_seg_i(trk_seg_i),
      .trk_seg_q(trk_seg_q),
      .trk_seg_mc(trk_seg_mc),
      .trk_seg_scale(trk_seg_scale)
  );

endmodule
