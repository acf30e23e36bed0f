// Formal stand-in for the register block: every field is left free for the wrapper to constrain.
module dbd_out_regs (
    clk,
    rst_n,
    reg_access,
    reg_write,
    reg_addr,
    reg_wdata,
    reg_rdata,
    reg_err,
    cfg_car_en,
    cfg_car_decim,
    cfg_car_rolloff,
    cfg_car_uwsel,
    cfg_car_l0,
    cfg_car_win,
    cfg_car_nco,
    cfg_car_mfstep,
    cfg_car_cps,
    cfg_car_dueofs,
    cfg_car_rbase,
    cfg_car_rsize,
    cfg_car_loop,
    cfg_car_fdelay,
    cfg_vno_en,
    cfg_vno_quota,
    cfg_vno_quantum,
    cfg_vno_icap,
    cfg_det_eta,
    cfg_hdr_dmax,
    axi_stop,
    ring_base,
    ring_log2,
    ring_stride,
    ring_cons,
    vno_restart,
    axi_idle,
    ring_prod,
    ring_halted,
    vno_drained,
    sch_vno_pages,
    mf_ovf,
    set_record,
    set_bus_error,
    set_drop,
    stat_rd_vno,
    stat_rd_index,
    stat_rd_data,
    irq
);
  // Shared constants, not all of them are used in this module.
  /* verilator lint_off UNUSEDPARAM */

  `include "dbd_defs.vh"
  `include "dbd_out_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire reg_access;
  input wire reg_write;
  input wire [OUT_OFS_W-1:0] reg_addr;
  input wire [31:0] reg_wdata;
  output wire [31:0] reg_rdata;
  output wire reg_err;
  output wire [DBD_NCAR-1:0] cfg_car_en;
  output wire [DBD_NCAR*3-1:0] cfg_car_decim;
  output wire [DBD_NCAR*2-1:0] cfg_car_rolloff;
  output wire [DBD_NCAR*DBD_UWSEL_W-1:0] cfg_car_uwsel;
  output wire [DBD_NCAR*DBD_L0_W-1:0] cfg_car_l0;
  output wire [DBD_NCAR*DBD_WIN_W-1:0] cfg_car_win;
  output wire [DBD_NCAR*32-1:0] cfg_car_nco;
  output wire [DBD_NCAR*32-1:0] cfg_car_mfstep;
  output wire [DBD_NCAR*24-1:0] cfg_car_cps;
  output wire [DBD_NCAR*24-1:0] cfg_car_dueofs;
  output wire [DBD_NCAR*11-1:0] cfg_car_rbase;
  output wire [DBD_NCAR*12-1:0] cfg_car_rsize;
  output wire [DBD_NCAR*8-1:0] cfg_car_loop;
  output wire [DBD_NCAR*OUT_FDELAY_W-1:0] cfg_car_fdelay;
  output wire [DBD_NVNO-1:0] cfg_vno_en;
  output wire [DBD_NVNO*DBD_QUOTA_W-1:0] cfg_vno_quota;
  output wire [DBD_NVNO*DBD_QUANTUM_W-1:0] cfg_vno_quantum;
  output wire [DBD_NVNO*DBD_ITER_W-1:0] cfg_vno_icap;
  output wire [15:0] cfg_det_eta;
  output wire [2:0] cfg_hdr_dmax;
  output wire axi_stop;
  output wire [DBD_NVNO*(DBD_AXI_AW-6)-1:0] ring_base;
  output wire [DBD_NVNO*OUT_LOG2_W-1:0] ring_log2;
  output wire [DBD_NVNO*OUT_STRIDE_W-1:0] ring_stride;
  output wire [DBD_NVNO*OUT_IDX_W-1:0] ring_cons;
  output wire [DBD_NVNO-1:0] vno_restart;
  input wire axi_idle;
  input wire [DBD_NVNO*OUT_IDX_W-1:0] ring_prod;
  input wire [DBD_NVNO-1:0] ring_halted;
  input wire [DBD_NVNO-1:0] vno_drained;
  input wire [DBD_NVNO*DBD_QUOTA_W-1:0] sch_vno_pages;
  input wire [DBD_NCAR-1:0] mf_ovf;
  input wire [DBD_NVNO-1:0] set_record;
  input wire [DBD_NVNO-1:0] set_bus_error;
  input wire [DBD_NVNO-1:0] set_drop;
  output wire [DBD_VNO_W-1:0] stat_rd_vno;
  output wire [OUT_CNT_IDX_W-1:0] stat_rd_index;
  input wire [OUT_CNT_W-1:0] stat_rd_data;
  output wire [DBD_NVNO-1:0] irq;

endmodule
