// Digital down-converter with 8 carrier slots and the superframe strobe counter.
module dbd_ddc (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         adc_valid,
    input  wire [ 15:0] adc_i,
    input  wire [ 15:0] adc_q,
    input  wire [ 47:0] tmr_timestamp,
    input  wire         tmr_sf_strobe,
    input  wire [  7:0] cfg_car_en,
    input  wire [ 23:0] cfg_car_decim,
    input  wire [255:0] cfg_car_nco,
    output wire [  7:0] ddc_mf_valid,
    output wire [127:0] ddc_mf_i,
    output wire [127:0] ddc_mf_q,
    output wire [  7:0] ddc_mf_sf,
    output wire [ 15:0] ddc_mf_sfn,
    output reg          ddc_sf_pulse,
    output reg  [  1:0] ddc_sfn,
    output reg  [ 47:0] ddc_sf_time
);

  `include "dbd_defs.vh"
  `include "dbd_ddc_defs.vh"

  // STROBE COUNTER
  wire                 strobe = adc_valid && tmr_sf_strobe;
  wire [DBD_SFN_W-1:0] strobe_number = ddc_sfn + 2'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddc_sf_pulse <= 1'b0;
      ddc_sfn      <= {DBD_SFN_W{1'b0}};
      ddc_sf_time  <= {DBD_TIME_W{1'b0}};
    end else begin
      ddc_sf_pulse <= strobe;
      if (strobe) begin
        ddc_sfn     <= strobe_number;
        ddc_sf_time <= tmr_timestamp;
      end
    end
  end

  // CARRIER SLOTS
  genvar c;
  generate
    for (c = 0; c < DBD_NCAR; c = c + 1) begin : g_car
      wire                  mix_valid;
      wire [DDC_DATA_W-1:0] mix_i;
      wire [DDC_DATA_W-1:0] mix_q;
      wire                  mix_mark;
      wire [ DBD_SFN_W-1:0] mix_sfn;

      dbd_ddc_mixer u_mixer (
          .clk      (clk),
          .rst_n    (rst_n),
          .car_en   (cfg_car_en[c]),
          .car_nco  (cfg_car_nco[c*DDC_PHASE_W+:DDC_PHASE_W]),
          .in_valid (adc_valid),
          .in_i     (adc_i),
          .in_q     (adc_q),
          .in_mark  (strobe),
          .in_sfn   (strobe_number),
          .mix_valid(mix_valid),
          .mix_i    (mix_i),
          .mix_q    (mix_q),
          .mix_mark (mix_mark),
          .mix_sfn  (mix_sfn)
      );

      dbd_ddc_hb u_hb (
          .clk      (clk),
          .rst_n    (rst_n),
          .car_en   (cfg_car_en[c]),
          .car_decim(cfg_car_decim[c*DDC_DECIM_W+:DDC_DECIM_W]),
          .in_valid (mix_valid),
          .in_i     (mix_i),
          .in_q     (mix_q),
          .in_mark  (mix_mark),
          .in_sfn   (mix_sfn),
          .out_valid(ddc_mf_valid[c]),
          .out_i    (ddc_mf_i[c*DBD_SAMP_W+:DBD_SAMP_W]),
          .out_q    (ddc_mf_q[c*DBD_SAMP_W+:DBD_SAMP_W]),
          .out_sf   (ddc_mf_sf[c]),
          .out_sfn  (ddc_mf_sfn[c*DBD_SFN_W+:DBD_SFN_W])
      );
    end
  endgenerate

  // SLOTS LEFT OUT
  // A layout build with fewer carriers drives the outputs of the missing slots low.
  localparam PORT_SLOTS = 1 << DBD_CAR_W;

  generate
    if (DBD_NCAR < PORT_SLOTS) begin : g_left_out
      localparam MISSING = PORT_SLOTS - DBD_NCAR;

      assign ddc_mf_valid[PORT_SLOTS-1:DBD_NCAR] = {MISSING{1'b0}};
      assign ddc_mf_i[PORT_SLOTS*DBD_SAMP_W-1:DBD_NCAR*DBD_SAMP_W] = {(MISSING * DBD_SAMP_W) {1'b0}};
      assign ddc_mf_q[PORT_SLOTS*DBD_SAMP_W-1:DBD_NCAR*DBD_SAMP_W] = {(MISSING * DBD_SAMP_W) {1'b0}};
      assign ddc_mf_sf[PORT_SLOTS-1:DBD_NCAR] = {MISSING{1'b0}};
      assign ddc_mf_sfn[PORT_SLOTS*DBD_SFN_W-1:DBD_NCAR*DBD_SFN_W] = {(MISSING * DBD_SFN_W) {1'b0}};

      wire unused_missing_cfg = &{
        1'b0,
        cfg_car_en[PORT_SLOTS-1:DBD_NCAR],
        cfg_car_decim[PORT_SLOTS*DDC_DECIM_W-1:DBD_NCAR*DDC_DECIM_W],
        cfg_car_nco[PORT_SLOTS*DDC_PHASE_W-1:DBD_NCAR*DDC_PHASE_W]
      };
    end
  endgenerate

endmodule
