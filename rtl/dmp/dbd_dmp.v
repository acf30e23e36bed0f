// Demapper shared by all carriers, built from its staging, projection, metric and LLR parts.
module dbd_dmp (
    clk,
    rst_n,
    trk_seg_valid,
    trk_seg_car,
    trk_seg_first,
    trk_seg_last,
    trk_seg_i,
    trk_seg_q,
    trk_seg_mc,
    trk_seg_scale,
    dmp_seg_ready,
    trk_bend_valid,
    trk_bend_car,
    trk_bend_code,
    trk_bend_esno,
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
    dmp_end_esno
);

  `include "dbd_defs.vh"
  `include "dbd_dmp_defs.vh"

  localparam TAG_W = 1 + DMP_LANE_W + 1;

  input wire clk;
  input wire rst_n;
  input wire trk_seg_valid;
  input wire [DBD_CAR_W-1:0] trk_seg_car;
  input wire trk_seg_first;
  input wire trk_seg_last;
  input wire [DBD_SAMP_W-1:0] trk_seg_i;
  input wire [DBD_SAMP_W-1:0] trk_seg_q;
  input wire [DBD_MC_W-1:0] trk_seg_mc;
  input wire [DBD_SCALE_W-1:0] trk_seg_scale;
  output wire dmp_seg_ready;
  input wire trk_bend_valid;
  input wire [DBD_CAR_W-1:0] trk_bend_car;
  input wire [DBD_END_W-1:0] trk_bend_code;
  input wire [DBD_ESNO_W-1:0] trk_bend_esno;
  input wire sch_adm_valid;
  input wire [DBD_CAR_W-1:0] sch_adm_car;
  input wire sch_adm_grant;
  input wire [DBD_DESC_W-1:0] sch_adm_desc;
  output wire dmp_wr_req;
  input wire sch_dmp_gnt;
  output wire [DBD_DESC_W-1:0] dmp_wr_desc;
  output wire [DBD_CW_WORD_W-1:0] dmp_wr_word;
  output wire [DBD_WORD_W-1:0] dmp_wr_data;
  output wire dmp_end_valid;
  output wire [DBD_DESC_W-1:0] dmp_end_desc;
  output wire [DBD_END_W-1:0] dmp_end_code;
  output wire [DBD_ESNO_W-1:0] dmp_end_esno;

  // DEMAPPER BUSES
  wire in_valid;
  wire [DBD_SAMP_W-1:0] in_i;
  wire [DBD_SAMP_W-1:0] in_q;
  wire [1:0] in_mod;
  wire [7:0] in_ring;
  wire [DBD_SCALE_W-1:0] in_scale;
  wire [TAG_W-1:0] in_tag;
  wire [DMP_NANGLE*DMP_PROJ_W-1:0] proj;
  wire [DMP_NPOINT*DMP_METRIC_W-1:0] metric;
  wire demap_valid;
  wire [DMP_MAXBITS*DBD_LLR_W-1:0] demap_llr;
  wire [TAG_W-1:0] demap_tag;

  // STAGING AND WRITES
  dbd_dmp_stage u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .trk_seg_valid(trk_seg_valid),
      .trk_seg_car(trk_seg_car),
      .trk_seg_first(trk_seg_first),
      .trk_seg_last(trk_seg_last),
      .trk_seg_i(trk_seg_i),
      .trk_seg_q(trk_seg_q),
      .trk_seg_mc(trk_seg_mc),
      .trk_seg_scale(trk_seg_scale),
      .dmp_seg_ready(dmp_seg_ready),
      .trk_bend_valid(trk_bend_valid),
      .trk_bend_car(trk_bend_car),
      .trk_bend_code(trk_bend_code),
      .trk_bend_esno(trk_bend_esno),
      .sch_adm_valid(sch_adm_valid),
      .sch_adm_car(sch_adm_car),
      .sch_adm_grant(sch_adm_grant),
      .sch_adm_desc(sch_adm_desc),
      .dmp_wr_req(dmp_wr_req),
      .sch_dmp_gnt(sch_dmp_gnt),
      .dmp_wr_desc(dmp_wr_desc),
      .dmp_wr_word(dmp_wr_word),
      .dmp_wr_data(dmp_wr_data),
      .dmp_end_valid(dmp_end_valid),
      .dmp_end_desc(dmp_end_desc),
      .dmp_end_code(dmp_end_code),
      .dmp_end_esno(dmp_end_esno),
      .in_valid(in_valid),
      .in_i(in_i),
      .in_q(in_q),
      .in_mod(in_mod),
      .in_ring(in_ring),
      .in_scale(in_scale),
      .in_tag(in_tag),
      .demap_valid(demap_valid),
      .demap_llr(demap_llr),
      .demap_tag(demap_tag)
  );

  // PROJECTIONS
  dbd_dmp_proj u_proj (
      .clk(clk),
      .in_i(in_i),
      .in_q(in_q),
      .out_proj(proj)
  );

  // POINT METRICS
  dbd_dmp_metric u_metric (
      .clk(clk),
      .in_mod(in_mod),
      .in_ring(in_ring),
      .in_proj(proj),
      .out_metric(metric)
  );

  // LLRS
  dbd_dmp_demap #(
      .TAG_W(TAG_W)
  ) u_demap (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_metric(metric),
      .in_scale(in_scale),
      .in_tag(in_tag),
      .out_valid(demap_valid),
      .out_llr(demap_llr),
      .out_tag(demap_tag)
  );

endmodule
