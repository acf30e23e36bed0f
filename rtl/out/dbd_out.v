// Output unit: APB registers, statistics, descriptor rings and the AXI4 write manager.
module dbd_out (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    cfg_addr,
    cfg_wdata,
    cfg_write,
    cfg_mf_valid,
    cfg_btp_valid,
    cfg_det_valid,
    cfg_hdr_valid,
    cfg_ldpc_valid,
    mf_cfg_ready,
    mf_cfg_rdata,
    mf_cfg_err,
    btp_cfg_ready,
    btp_cfg_rdata,
    btp_cfg_err,
    det_cfg_ready,
    det_cfg_rdata,
    det_cfg_err,
    hdr_cfg_ready,
    hdr_cfg_rdata,
    hdr_cfg_err,
    ldpc_cfg_ready,
    ldpc_cfg_rdata,
    ldpc_cfg_err,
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
    det_evt0_valid,
    det_evt0_vno,
    det_evt0_code,
    det_evt1_valid,
    det_evt1_vno,
    det_evt1_code,
    hdr_evt_valid,
    hdr_evt_vno,
    hdr_evt_code,
    sch_evt_valid,
    sch_evt_vno,
    sch_evt_code,
    btp_ooo_valid,
    btp_ooo_vno,
    sch_dstat_valid,
    sch_dstat_vno,
    sch_dstat_clocks,
    sch_dstat_iters,
    mf_ovf,
    out_ring_avail,
    sch_resv_valid,
    sch_resv_vno,
    sch_unresv_valid,
    sch_unresv_vno,
    sch_rec_valid,
    out_rec_ready,
    sch_rec_desc,
    sch_rec_page,
    sch_rec_vno,
    sch_rec_car,
    sch_rec_sfn,
    sch_rec_slot,
    sch_rec_modcod,
    sch_rec_mod,
    sch_rec_code,
    sch_rec_long,
    sch_rec_sftime,
    sch_rec_esno,
    sch_rec_timing,
    sch_rec_freq,
    sch_rec_iters,
    sch_rec_synd_ok,
    sch_rec_crc_ok,
    sch_rec_clocks,
    sch_rec_bytes,
    out_rel_valid,
    out_rel_desc,
    out_rel_err,
    out_rd_req,
    sch_out_gnt,
    out_rd_page,
    out_rd_word,
    sch_out_rvalid,
    sch_out_rdata,
    sch_vno_idle,
    sch_vno_pages,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    irq
);

  `include "dbd_defs.vh"
  `include "dbd_out_defs.vh"

  input wire clk;
  input wire rst_n;
  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [DBD_APB_AW-1:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [31:0] prdata;
  output wire pready;
  output wire pslverr;
  // configuration bus
  output wire [DBD_CFG_AW-1:0] cfg_addr;
  output wire [31:0] cfg_wdata;
  output wire cfg_write;
  output wire cfg_mf_valid;
  output wire cfg_btp_valid;
  output wire cfg_det_valid;
  output wire cfg_hdr_valid;
  output wire cfg_ldpc_valid;
  input wire mf_cfg_ready;
  input wire [31:0] mf_cfg_rdata;
  input wire mf_cfg_err;
  input wire btp_cfg_ready;
  input wire [31:0] btp_cfg_rdata;
  input wire btp_cfg_err;
  input wire det_cfg_ready;
  input wire [31:0] det_cfg_rdata;
  input wire det_cfg_err;
  input wire hdr_cfg_ready;
  input wire [31:0] hdr_cfg_rdata;
  input wire hdr_cfg_err;
  input wire ldpc_cfg_ready;
  input wire [31:0] ldpc_cfg_rdata;
  input wire ldpc_cfg_err;
  // register fields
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
  // statistics events
  input wire det_evt0_valid;
  input wire [DBD_VNO_W-1:0] det_evt0_vno;
  input wire [DBD_EVT_W-1:0] det_evt0_code;
  input wire det_evt1_valid;
  input wire [DBD_VNO_W-1:0] det_evt1_vno;
  input wire [DBD_EVT_W-1:0] det_evt1_code;
  input wire hdr_evt_valid;
  input wire [DBD_VNO_W-1:0] hdr_evt_vno;
  input wire [DBD_EVT_W-1:0] hdr_evt_code;
  input wire sch_evt_valid;
  input wire [DBD_VNO_W-1:0] sch_evt_vno;
  input wire [DBD_EVT_W-1:0] sch_evt_code;
  input wire btp_ooo_valid;
  input wire [DBD_VNO_W-1:0] btp_ooo_vno;
  input wire sch_dstat_valid;
  input wire [DBD_VNO_W-1:0] sch_dstat_vno;
  input wire [DBD_DCLK_W-1:0] sch_dstat_clocks;
  input wire [DBD_ITER_W-1:0] sch_dstat_iters;
  input wire [DBD_NCAR-1:0] mf_ovf;
  // scheduler
  output wire [DBD_NVNO-1:0] out_ring_avail;
  input wire sch_resv_valid;
  input wire [DBD_VNO_W-1:0] sch_resv_vno;
  input wire sch_unresv_valid;
  input wire [DBD_VNO_W-1:0] sch_unresv_vno;
  input wire sch_rec_valid;
  output wire out_rec_ready;
  input wire [DBD_DESC_W-1:0] sch_rec_desc;
  input wire [DBD_PAGE_W-1:0] sch_rec_page;
  input wire [DBD_VNO_W-1:0] sch_rec_vno;
  input wire [DBD_CAR_W-1:0] sch_rec_car;
  input wire [DBD_SFN_W-1:0] sch_rec_sfn;
  input wire [DBD_SLOT_W-1:0] sch_rec_slot;
  input wire [DBD_MODCOD_W-1:0] sch_rec_modcod;
  input wire [1:0] sch_rec_mod;
  input wire [DBD_CODE_W-1:0] sch_rec_code;
  input wire sch_rec_long;
  input wire [DBD_TIME_W-1:0] sch_rec_sftime;
  input wire [DBD_ESNO_W-1:0] sch_rec_esno;
  input wire [DBD_TIMING_W-1:0] sch_rec_timing;
  input wire [DBD_FREQ_W-1:0] sch_rec_freq;
  input wire [DBD_ITER_W-1:0] sch_rec_iters;
  input wire sch_rec_synd_ok;
  input wire sch_rec_crc_ok;
  input wire [DBD_DCLK_W-1:0] sch_rec_clocks;
  input wire [15:0] sch_rec_bytes;
  output wire out_rel_valid;
  output wire [DBD_DESC_W-1:0] out_rel_desc;
  output wire out_rel_err;
  output wire out_rd_req;
  input wire sch_out_gnt;
  output wire [DBD_PAGE_W-1:0] out_rd_page;
  output wire [DBD_CW_WORD_W-1:0] out_rd_word;
  input wire sch_out_rvalid;
  input wire [DBD_WORD_W-1:0] sch_out_rdata;
  input wire [DBD_NVNO-1:0] sch_vno_idle;
  input wire [DBD_NVNO*DBD_QUOTA_W-1:0] sch_vno_pages;
  // AXI4 manager
  output wire [DBD_AXI_IDW-1:0] m_axi_awid;
  output wire [DBD_AXI_AW-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [DBD_AXI_DW-1:0] m_axi_wdata;
  output wire [7:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [DBD_AXI_IDW-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  // interrupts
  output wire [DBD_NVNO-1:0] irq;

  // INTERNAL BUSES
  wire                               reg_access;
  wire                               reg_write;
  wire [              OUT_OFS_W-1:0] reg_addr;
  wire [                       31:0] reg_wdata;
  wire [                       31:0] reg_rdata;
  wire                               reg_err;
  wire                               axi_stop;
  wire                               axi_idle;
  wire [DBD_NVNO*(DBD_AXI_AW-6)-1:0] ring_base;
  wire [    DBD_NVNO*OUT_LOG2_W-1:0] ring_log2;
  wire [  DBD_NVNO*OUT_STRIDE_W-1:0] ring_stride;
  wire [     DBD_NVNO*OUT_IDX_W-1:0] ring_cons;
  wire [     DBD_NVNO*OUT_IDX_W-1:0] ring_prod;
  wire [     DBD_NVNO*OUT_IDX_W-1:0] ring_prod_next;
  wire [               DBD_NVNO-1:0] ring_room;
  wire [               DBD_NVNO-1:0] ring_halted;
  wire [               DBD_NVNO-1:0] vno_restart;
  wire [               DBD_NVNO-1:0] vno_drained;
  wire [               DBD_NVNO-1:0] set_bus_error;
  wire [               DBD_NVNO-1:0] set_drop;
  wire [               DBD_NVNO-1:0] set_record;
  wire [              DBD_VNO_W-1:0] stat_rd_vno;
  wire [          OUT_CNT_IDX_W-1:0] stat_rd_index;
  wire [              OUT_CNT_W-1:0] stat_rd_data;
  wire                               rel_evt_valid;
  wire [              DBD_VNO_W-1:0] rel_evt_vno;
  wire                               rel_evt_ok;
  wire                               rel_evt_crc_ok;
  wire                               accept_valid;
  wire [              DBD_VNO_W-1:0] accept_vno;
  wire [     DBD_NVNO*OUT_SLOTS-1:0] slot_valid;
  wire [               DBD_NVNO-1:0] queue_nonempty;
  wire [               DBD_NVNO-1:0] start_pend;
  wire                               start_valid;
  wire [              DBD_VNO_W-1:0] start_vno;
  wire [             DBD_DESC_W-1:0] start_desc;
  wire                               start_crc_ok;
  wire                               burst_valid;
  wire [              DBD_VNO_W-1:0] burst_vno;
  wire                               burst_sent;
  wire                               burst_last;
  wire                               drop_valid;
  wire [              DBD_VNO_W-1:0] drop_vno;
  wire [             DBD_DESC_W-1:0] drop_desc;
  wire                               drop_ready;
  wire                               resp_valid;
  wire [              DBD_VNO_W-1:0] resp_vno;
  wire                               resp_err;
  wire                               wfifo_room;
  wire                               awq_room;
  wire                               wfifo_push;
  wire [             DBD_AXI_DW-1:0] wfifo_data;
  wire                               wfifo_last;
  wire                               awq_push;
  wire [            DBD_AXI_IDW-1:0] awq_id;
  wire [             DBD_AXI_AW-1:0] awq_addr;
  wire [                        3:0] awq_len;
  wire                               builder_idle;

  genvar gv;
  generate
    for (gv = 0; gv < DBD_NVNO; gv = gv + 1) begin : g_vno
      assign set_record[gv]  = rel_evt_valid && rel_evt_ok && (rel_evt_vno == gv);
      assign vno_drained[gv] = sch_vno_idle[gv] && (slot_valid[gv*OUT_SLOTS+:OUT_SLOTS] == 2'b00);
    end
  endgenerate

  // APB SLAVE
  dbd_out_apb u_apb (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .reg_access    (reg_access),
      .reg_write     (reg_write),
      .reg_addr      (reg_addr),
      .reg_wdata     (reg_wdata),
      .reg_rdata     (reg_rdata),
      .reg_err       (reg_err),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_write     (cfg_write),
      .cfg_mf_valid  (cfg_mf_valid),
      .cfg_btp_valid (cfg_btp_valid),
      .cfg_det_valid (cfg_det_valid),
      .cfg_hdr_valid (cfg_hdr_valid),
      .cfg_ldpc_valid(cfg_ldpc_valid),
      .mf_cfg_ready  (mf_cfg_ready),
      .mf_cfg_rdata  (mf_cfg_rdata),
      .mf_cfg_err    (mf_cfg_err),
      .btp_cfg_ready (btp_cfg_ready),
      .btp_cfg_rdata (btp_cfg_rdata),
      .btp_cfg_err   (btp_cfg_err),
      .det_cfg_ready (det_cfg_ready),
      .det_cfg_rdata (det_cfg_rdata),
      .det_cfg_err   (det_cfg_err),
      .hdr_cfg_ready (hdr_cfg_ready),
      .hdr_cfg_rdata (hdr_cfg_rdata),
      .hdr_cfg_err   (hdr_cfg_err),
      .ldpc_cfg_ready(ldpc_cfg_ready),
      .ldpc_cfg_rdata(ldpc_cfg_rdata),
      .ldpc_cfg_err  (ldpc_cfg_err)
  );

  // REGISTERS
  dbd_out_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_access     (reg_access),
      .reg_write      (reg_write),
      .reg_addr       (reg_addr),
      .reg_wdata      (reg_wdata),
      .reg_rdata      (reg_rdata),
      .reg_err        (reg_err),
      .cfg_car_en     (cfg_car_en),
      .cfg_car_decim  (cfg_car_decim),
      .cfg_car_rolloff(cfg_car_rolloff),
      .cfg_car_uwsel  (cfg_car_uwsel),
      .cfg_car_l0     (cfg_car_l0),
      .cfg_car_win    (cfg_car_win),
      .cfg_car_nco    (cfg_car_nco),
      .cfg_car_mfstep (cfg_car_mfstep),
      .cfg_car_cps    (cfg_car_cps),
      .cfg_car_dueofs (cfg_car_dueofs),
      .cfg_car_rbase  (cfg_car_rbase),
      .cfg_car_rsize  (cfg_car_rsize),
      .cfg_car_loop   (cfg_car_loop),
      .cfg_car_fdelay (cfg_car_fdelay),
      .cfg_vno_en     (cfg_vno_en),
      .cfg_vno_quota  (cfg_vno_quota),
      .cfg_vno_quantum(cfg_vno_quantum),
      .cfg_vno_icap   (cfg_vno_icap),
      .cfg_det_eta    (cfg_det_eta),
      .cfg_hdr_dmax   (cfg_hdr_dmax),
      .axi_stop       (axi_stop),
      .ring_base      (ring_base),
      .ring_log2      (ring_log2),
      .ring_stride    (ring_stride),
      .ring_cons      (ring_cons),
      .vno_restart    (vno_restart),
      .axi_idle       (axi_idle),
      .ring_prod      (ring_prod),
      .ring_halted    (ring_halted),
      .vno_drained    (vno_drained),
      .sch_vno_pages  (sch_vno_pages),
      .mf_ovf         (mf_ovf),
      .set_record     (set_record),
      .set_bus_error  (set_bus_error),
      .set_drop       (set_drop),
      .stat_rd_vno    (stat_rd_vno),
      .stat_rd_index  (stat_rd_index),
      .stat_rd_data   (stat_rd_data),
      .irq            (irq)
  );

  // STATISTICS
  dbd_out_stats u_stats (
      .clk             (clk),
      .rst_n           (rst_n),
      .det_evt0_valid  (det_evt0_valid),
      .det_evt0_vno    (det_evt0_vno),
      .det_evt0_code   (det_evt0_code),
      .det_evt1_valid  (det_evt1_valid),
      .det_evt1_vno    (det_evt1_vno),
      .det_evt1_code   (det_evt1_code),
      .hdr_evt_valid   (hdr_evt_valid),
      .hdr_evt_vno     (hdr_evt_vno),
      .hdr_evt_code    (hdr_evt_code),
      .sch_evt_valid   (sch_evt_valid),
      .sch_evt_vno     (sch_evt_vno),
      .sch_evt_code    (sch_evt_code),
      .btp_ooo_valid   (btp_ooo_valid),
      .btp_ooo_vno     (btp_ooo_vno),
      .sch_dstat_valid (sch_dstat_valid),
      .sch_dstat_vno   (sch_dstat_vno),
      .sch_dstat_clocks(sch_dstat_clocks),
      .sch_dstat_iters (sch_dstat_iters),
      .rel_evt_valid   (rel_evt_valid),
      .rel_evt_vno     (rel_evt_vno),
      .rel_evt_ok      (rel_evt_ok),
      .rel_evt_crc_ok  (rel_evt_crc_ok),
      .stat_rd_vno     (stat_rd_vno),
      .stat_rd_index   (stat_rd_index),
      .stat_rd_data    (stat_rd_data),
      .set_drop        (set_drop)
  );

  // RING ACCOUNTING
  dbd_out_ring u_ring (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_vno_en      (cfg_vno_en),
      .ring_log2       (ring_log2),
      .ring_cons       (ring_cons),
      .ring_halted     (ring_halted),
      .sch_resv_valid  (sch_resv_valid),
      .sch_resv_vno    (sch_resv_vno),
      .sch_unresv_valid(sch_unresv_valid),
      .sch_unresv_vno  (sch_unresv_vno),
      .accept_valid    (accept_valid),
      .accept_vno      (accept_vno),
      .rel_evt_valid   (rel_evt_valid),
      .rel_evt_vno     (rel_evt_vno),
      .rel_evt_ok      (rel_evt_ok),
      .slot_valid      (slot_valid),
      .out_ring_avail  (out_ring_avail),
      .ring_prod       (ring_prod),
      .ring_prod_next  (ring_prod_next),
      .ring_room       (ring_room)
  );

  // RECORDS AND BURSTS
  dbd_out_rec u_rec (
      .clk            (clk),
      .rst_n          (rst_n),
      .sch_rec_valid  (sch_rec_valid),
      .out_rec_ready  (out_rec_ready),
      .sch_rec_desc   (sch_rec_desc),
      .sch_rec_page   (sch_rec_page),
      .sch_rec_vno    (sch_rec_vno),
      .sch_rec_car    (sch_rec_car),
      .sch_rec_sfn    (sch_rec_sfn),
      .sch_rec_slot   (sch_rec_slot),
      .sch_rec_modcod (sch_rec_modcod),
      .sch_rec_mod    (sch_rec_mod),
      .sch_rec_code   (sch_rec_code),
      .sch_rec_long   (sch_rec_long),
      .sch_rec_sftime (sch_rec_sftime),
      .sch_rec_esno   (sch_rec_esno),
      .sch_rec_timing (sch_rec_timing),
      .sch_rec_freq   (sch_rec_freq),
      .sch_rec_iters  (sch_rec_iters),
      .sch_rec_synd_ok(sch_rec_synd_ok),
      .sch_rec_crc_ok (sch_rec_crc_ok),
      .sch_rec_clocks (sch_rec_clocks),
      .sch_rec_bytes  (sch_rec_bytes),
      .accept_valid   (accept_valid),
      .accept_vno     (accept_vno),
      .out_rd_req     (out_rd_req),
      .out_rd_page    (out_rd_page),
      .out_rd_word    (out_rd_word),
      .sch_out_gnt    (sch_out_gnt),
      .sch_out_rvalid (sch_out_rvalid),
      .sch_out_rdata  (sch_out_rdata),
      .axi_stop       (axi_stop),
      .ring_base      (ring_base),
      .ring_log2      (ring_log2),
      .ring_stride    (ring_stride),
      .ring_prod_next (ring_prod_next),
      .ring_room      (ring_room),
      .ring_halted    (ring_halted),
      .slot_valid     (slot_valid),
      .queue_nonempty (queue_nonempty),
      .start_pend     (start_pend),
      .start_valid    (start_valid),
      .start_vno      (start_vno),
      .start_desc     (start_desc),
      .start_crc_ok   (start_crc_ok),
      .burst_valid    (burst_valid),
      .burst_vno      (burst_vno),
      .burst_sent     (burst_sent),
      .burst_last     (burst_last),
      .drop_valid     (drop_valid),
      .drop_vno       (drop_vno),
      .drop_desc      (drop_desc),
      .drop_ready     (drop_ready),
      .wfifo_room     (wfifo_room),
      .awq_room       (awq_room),
      .wfifo_push     (wfifo_push),
      .wfifo_data     (wfifo_data),
      .wfifo_last     (wfifo_last),
      .awq_push       (awq_push),
      .awq_id         (awq_id),
      .awq_addr       (awq_addr),
      .awq_len        (awq_len),
      .builder_idle   (builder_idle)
  );

  // RECORDS IN FLIGHT
  dbd_out_track u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (start_valid),
      .start_vno     (start_vno),
      .start_desc    (start_desc),
      .start_crc_ok  (start_crc_ok),
      .burst_valid   (burst_valid),
      .burst_vno     (burst_vno),
      .burst_sent    (burst_sent),
      .burst_last    (burst_last),
      .resp_valid    (resp_valid),
      .resp_vno      (resp_vno),
      .resp_err      (resp_err),
      .drop_valid    (drop_valid),
      .drop_vno      (drop_vno),
      .drop_desc     (drop_desc),
      .drop_ready    (drop_ready),
      .vno_restart   (vno_restart),
      .queue_nonempty(queue_nonempty),
      .start_pend    (start_pend),
      .out_rel_valid (out_rel_valid),
      .out_rel_desc  (out_rel_desc),
      .out_rel_err   (out_rel_err),
      .rel_evt_valid (rel_evt_valid),
      .rel_evt_vno   (rel_evt_vno),
      .rel_evt_ok    (rel_evt_ok),
      .rel_evt_crc_ok(rel_evt_crc_ok),
      .ring_halted   (ring_halted),
      .set_bus_error (set_bus_error),
      .slot_valid    (slot_valid)
  );

  // AXI CHANNELS
  dbd_out_axi u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .awq_push     (awq_push),
      .awq_id       (awq_id),
      .awq_addr     (awq_addr),
      .awq_len      (awq_len),
      .wfifo_push   (wfifo_push),
      .wfifo_data   (wfifo_data),
      .wfifo_last   (wfifo_last),
      .awq_room     (awq_room),
      .wfifo_room   (wfifo_room),
      .builder_idle (builder_idle),
      .resp_valid   (resp_valid),
      .resp_vno     (resp_vno),
      .resp_err     (resp_err),
      .axi_idle     (axi_idle),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready)
  );

endmodule
