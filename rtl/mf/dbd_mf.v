// Matched filter: control, two Farrow components and the shared RRC filter.
module dbd_mf (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  7:0] ddc_mf_valid,
    input  wire [127:0] ddc_mf_i,
    input  wire [127:0] ddc_mf_q,
    input  wire [  7:0] ddc_mf_sf,
    input  wire [ 15:0] ddc_mf_sfn,
    input  wire [  7:0] cfg_car_en,
    input  wire [ 15:0] cfg_car_rolloff,
    input  wire [255:0] cfg_car_mfstep,
    input  wire [ 13:0] cfg_addr,
    input  wire [ 31:0] cfg_wdata,
    input  wire         cfg_write,
    input  wire         cfg_mf_valid,
    output wire         mf_cfg_ready,
    output wire [ 31:0] mf_cfg_rdata,
    output wire         mf_cfg_err,
    output wire         mf_valid,
    output wire [  2:0] mf_car,
    output wire [ 15:0] mf_i,
    output wire [ 15:0] mf_q,
    output wire [ 31:0] mf_count,
    output wire         mf_sf,
    output wire [  1:0] mf_sfn,
    output wire [  7:0] mf_ovf
);

  `include "dbd_defs.vh"
  `include "dbd_mf_defs.vh"

  // CONTROL
  wire [4*DBD_SAMP_W-1:0] far_x_i;
  wire [4*DBD_SAMP_W-1:0] far_x_q;
  wire [     MF_MU_W-1:0] far_mu;
  wire                    rrc_lead_valid;
  wire [   DBD_CAR_W-1:0] rrc_lead_car;
  wire [             1:0] rrc_rolloff;

  dbd_mf_ctl u_ctl (
      .clk            (clk),
      .rst_n          (rst_n),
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
      .far_x_i        (far_x_i),
      .far_x_q        (far_x_q),
      .far_mu         (far_mu),
      .rrc_lead_valid (rrc_lead_valid),
      .rrc_lead_car   (rrc_lead_car),
      .rrc_rolloff    (rrc_rolloff),
      .mf_valid       (mf_valid),
      .mf_car         (mf_car),
      .mf_count       (mf_count),
      .mf_sf          (mf_sf),
      .mf_sfn         (mf_sfn),
      .mf_ovf         (mf_ovf)
  );

  // FARROW
  wire [DBD_SAMP_W-1:0] y_i;
  wire [DBD_SAMP_W-1:0] y_q;

  dbd_mf_farrow u_farrow_i (
      .clk (clk),
      .x_m1(far_x_i[3*DBD_SAMP_W+:DBD_SAMP_W]),
      .x_0 (far_x_i[2*DBD_SAMP_W+:DBD_SAMP_W]),
      .x_1 (far_x_i[DBD_SAMP_W+:DBD_SAMP_W]),
      .x_2 (far_x_i[0+:DBD_SAMP_W]),
      .mu  (far_mu),
      .y   (y_i)
  );

  dbd_mf_farrow u_farrow_q (
      .clk (clk),
      .x_m1(far_x_q[3*DBD_SAMP_W+:DBD_SAMP_W]),
      .x_0 (far_x_q[2*DBD_SAMP_W+:DBD_SAMP_W]),
      .x_1 (far_x_q[DBD_SAMP_W+:DBD_SAMP_W]),
      .x_2 (far_x_q[0+:DBD_SAMP_W]),
      .mu  (far_mu),
      .y   (y_q)
  );

  // RRC
  dbd_mf_rrc u_rrc (
      .clk       (clk),
      .rst_n     (rst_n),
      .car_en    (cfg_car_en),
      .lead_valid(rrc_lead_valid),
      .lead_car  (rrc_lead_car),
      .y_i       (y_i),
      .y_q       (y_q),
      .rolloff   (rrc_rolloff),
      .out_i     (mf_i),
      .out_q     (mf_q)
  );

endmodule
