// Region 0 register file, register fields to the units, status and interrupts.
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

  `include "dbd_defs.vh"
  `include "dbd_out_defs.vh"

  input wire clk;
  input wire rst_n;
  // access from the APB slave
  input wire reg_access;
  input wire reg_write;
  input wire [OUT_OFS_W-1:0] reg_addr;
  input wire [31:0] reg_wdata;
  output reg [31:0] reg_rdata;
  output reg reg_err;
  // register fields
  output reg [DBD_NCAR-1:0] cfg_car_en;
  output reg [DBD_NCAR*3-1:0] cfg_car_decim;
  output reg [DBD_NCAR*2-1:0] cfg_car_rolloff;
  output reg [DBD_NCAR*DBD_UWSEL_W-1:0] cfg_car_uwsel;
  output reg [DBD_NCAR*DBD_L0_W-1:0] cfg_car_l0;
  output reg [DBD_NCAR*DBD_WIN_W-1:0] cfg_car_win;
  output reg [DBD_NCAR*32-1:0] cfg_car_nco;
  output reg [DBD_NCAR*32-1:0] cfg_car_mfstep;
  output reg [DBD_NCAR*24-1:0] cfg_car_cps;
  output reg [DBD_NCAR*24-1:0] cfg_car_dueofs;
  output reg [DBD_NCAR*11-1:0] cfg_car_rbase;
  output reg [DBD_NCAR*12-1:0] cfg_car_rsize;
  output reg [DBD_NCAR*8-1:0] cfg_car_loop;
  output reg [DBD_NCAR*OUT_FDELAY_W-1:0] cfg_car_fdelay;
  output reg [DBD_NVNO-1:0] cfg_vno_en;
  output reg [DBD_NVNO*DBD_QUOTA_W-1:0] cfg_vno_quota;
  output reg [DBD_NVNO*DBD_QUANTUM_W-1:0] cfg_vno_quantum;
  output reg [DBD_NVNO*DBD_ITER_W-1:0] cfg_vno_icap;
  output reg [15:0] cfg_det_eta;
  output reg [2:0] cfg_hdr_dmax;
  output reg axi_stop;
  output reg [DBD_NVNO*(DBD_AXI_AW-6)-1:0] ring_base;
  output reg [DBD_NVNO*OUT_LOG2_W-1:0] ring_log2;
  output reg [DBD_NVNO*OUT_STRIDE_W-1:0] ring_stride;
  output reg [DBD_NVNO*OUT_IDX_W-1:0] ring_cons;
  output reg [DBD_NVNO-1:0] vno_restart;
  // state shown in registers
  input wire axi_idle;
  input wire [DBD_NVNO*OUT_IDX_W-1:0] ring_prod;
  input wire [DBD_NVNO-1:0] ring_halted;
  input wire [DBD_NVNO-1:0] vno_drained;
  input wire [DBD_NVNO*DBD_QUOTA_W-1:0] sch_vno_pages;
  input wire [DBD_NCAR-1:0] mf_ovf;
  input wire [DBD_NVNO-1:0] set_record;
  input wire [DBD_NVNO-1:0] set_bus_error;
  input wire [DBD_NVNO-1:0] set_drop;
  // statistics read
  output wire [DBD_VNO_W-1:0] stat_rd_vno;
  output wire [OUT_CNT_IDX_W-1:0] stat_rd_index;
  input wire [OUT_CNT_W-1:0] stat_rd_data;
  // interrupts
  output reg [DBD_NVNO-1:0] irq;

  integer i;

  // STATE NOT DRIVEN OUT
  reg [DBD_NCAR-1:0] mf_ovf_flag;
  reg [OUT_OVF_W-1:0] ovf_count[0:DBD_NCAR-1];
  reg [OUT_ST_W-1:0] vno_status[0:DBD_NVNO-1];
  reg [OUT_ST_W-1:0] irq_mask[0:DBD_NVNO-1];
  reg [DBD_ITER_W-1:0] icap_reg[0:DBD_NVNO-1];  // as written, 0 kept

  // ADDRESS DECODE
  wire ofs_high_zero = (reg_addr[15:12] == 4'd0);
  wire in_global = ofs_high_zero && (reg_addr[11:8] == 4'h0);
  wire in_car = ofs_high_zero && (reg_addr[11:8] == 4'h1);
  wire in_vno = ofs_high_zero && (reg_addr[11:9] == 3'b010);
  wire in_stat = ofs_high_zero && (reg_addr[11:9] == 3'b100);
  wire [5:0] global_word = reg_addr[7:2];
  wire [DBD_CAR_W-1:0] car_sel = reg_addr[7:5];
  wire [2:0] car_word = reg_addr[4:2];
  wire [DBD_VNO_W-1:0] vno_sel = reg_addr[8:6];
  wire car_exists = !OUT_CAR_FEW || ({1'b0, car_sel} < OUT_CAR_COUNT);
  wire vno_exists = !OUT_VNO_FEW || ({1'b0, vno_sel} < OUT_VNO_COUNT);
  wire [OUT_CAR_IW-1:0] car_entry = car_exists ? car_sel[OUT_CAR_IW-1:0] : {OUT_CAR_IW{1'b0}};
  wire [OUT_VNO_IW-1:0] vno_entry = vno_exists ? vno_sel[OUT_VNO_IW-1:0] : {OUT_VNO_IW{1'b0}};
  wire signed [31:0] car_index = $signed({{(32 - OUT_CAR_IW) {1'b0}}, car_entry});
  wire signed [31:0] vno_index = $signed({{(32 - OUT_VNO_IW) {1'b0}}, vno_entry});
  wire [3:0] vno_word = reg_addr[5:2];

  wire [1:0] unused_byte_addr = reg_addr[1:0];

  assign stat_rd_vno   = vno_sel;
  assign stat_rd_index = vno_word;

  // READ DATA AND ERRORS
  always @(*) begin
    reg_rdata = 32'd0;
    reg_err   = 1'b1;
    if (in_global) begin
      case (global_word)
        OUT_REG_ID[7:2]: begin
          reg_rdata = OUT_ID_VALUE;
          reg_err   = reg_write;
        end
        OUT_REG_CTRL[7:2]: begin
          reg_rdata = {31'd0, axi_stop};
          reg_err   = 1'b0;
        end
        OUT_REG_STATUS[7:2]: begin
          reg_rdata = {31'd0, axi_idle};
          reg_err   = reg_write;
        end
        OUT_REG_DET_ETA[7:2]: begin
          reg_rdata = {16'd0, cfg_det_eta};
          reg_err   = 1'b0;
        end
        OUT_REG_HDR_DMAX[7:2]: begin
          reg_rdata = {29'd0, cfg_hdr_dmax};
          reg_err   = 1'b0;
        end
        OUT_REG_MF_OVF[7:2]: begin
          reg_rdata = {{(32 - DBD_NCAR) {1'b0}}, mf_ovf_flag};
          reg_err   = 1'b0;
        end
        OUT_REG_IRQ[7:2]: begin
          reg_rdata = {{(32 - DBD_NVNO) {1'b0}}, irq};
          reg_err   = reg_write;
        end
        default: ;
      endcase
    end else if (in_car) begin
      reg_err = 1'b0;
      case (car_word)
        OUT_CAR_CTRL: begin
          reg_rdata = {
            cfg_car_loop[car_index*8+:8],
            3'd0,
            cfg_car_win[car_index*DBD_WIN_W+:DBD_WIN_W],
            1'b0,
            cfg_car_l0[car_index*DBD_L0_W+:DBD_L0_W],
            cfg_car_uwsel[car_index*DBD_UWSEL_W+:DBD_UWSEL_W],
            cfg_car_rolloff[car_index*2+:2],
            cfg_car_decim[car_index*3+:3],
            cfg_car_en[car_entry]
          };
        end
        OUT_CAR_NCO:    reg_rdata = cfg_car_nco[car_index*32+:32];
        OUT_CAR_MFSTEP: reg_rdata = cfg_car_mfstep[car_index*32+:32];
        OUT_CAR_CPS:    reg_rdata = {8'd0, cfg_car_cps[car_index*24+:24]};
        OUT_CAR_DUEOFS: reg_rdata = {8'd0, cfg_car_dueofs[car_index*24+:24]};
        OUT_CAR_REGION: begin
          reg_rdata = {4'd0, cfg_car_rsize[car_index*12+:12], 5'd0, cfg_car_rbase[car_index*11+:11]};
        end
        OUT_CAR_OVF_COUNT: begin
          reg_rdata = {16'd0, ovf_count[car_entry]};
          reg_err   = reg_write;
        end
        OUT_CAR_FDELAY: begin
          reg_rdata = {{(32 - OUT_FDELAY_W) {1'b0}}, cfg_car_fdelay[car_index*OUT_FDELAY_W+:OUT_FDELAY_W]};
        end
        default: reg_err = 1'b1;
      endcase
      if (!car_exists) reg_rdata = 32'd0;
    end else if (in_vno) begin
      reg_err = 1'b0;
      case (vno_word)
        OUT_VNO_CTRL: reg_rdata = {31'd0, cfg_vno_en[vno_entry]};
        OUT_VNO_STATUS: begin
          reg_rdata = {
            22'd0, vno_drained[vno_entry], ring_halted[vno_entry], 5'd0, vno_status[vno_entry]
          };
        end
        OUT_VNO_IRQ_MASK: reg_rdata = {29'd0, irq_mask[vno_entry]};
        OUT_VNO_QUOTA: reg_rdata = {25'd0, cfg_vno_quota[vno_index*DBD_QUOTA_W+:DBD_QUOTA_W]};
        OUT_VNO_QUANTUM: begin
          reg_rdata = {12'd0, cfg_vno_quantum[vno_index*DBD_QUANTUM_W+:DBD_QUANTUM_W]};
        end
        OUT_VNO_ICAP: reg_rdata = {26'd0, icap_reg[vno_entry]};
        OUT_RING_BASE: reg_rdata = {ring_base[vno_index*(DBD_AXI_AW-6)+:(DBD_AXI_AW-6)], 6'd0};
        OUT_RING_CFG: begin
          reg_rdata = {
            16'd0,
            ring_stride[vno_index*OUT_STRIDE_W+:OUT_STRIDE_W],
            4'd0,
            ring_log2[vno_index*OUT_LOG2_W+:OUT_LOG2_W]
          };
        end
        OUT_RING_PROD: begin
          reg_rdata = {16'd0, ring_prod[vno_index*OUT_IDX_W+:OUT_IDX_W]};
          reg_err   = reg_write;
        end
        OUT_RING_CONS: reg_rdata = {16'd0, ring_cons[vno_index*OUT_IDX_W+:OUT_IDX_W]};
        OUT_VNO_PAGES: begin
          reg_rdata = {25'd0, sch_vno_pages[vno_index*DBD_QUOTA_W+:DBD_QUOTA_W]};
          reg_err   = reg_write;
        end
        default: reg_err = 1'b1;
      endcase
      if (!vno_exists) reg_rdata = 32'd0;
    end else if (in_stat) begin
      reg_rdata = vno_exists ? stat_rd_data : 32'd0;
      reg_err   = reg_write;
    end
  end

  // WRITES
  wire do_write = reg_access && reg_write && !reg_err;
  wire wr_global = do_write && in_global;
  wire wr_car = do_write && in_car;
  wire wr_vno = do_write && in_vno;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axi_stop        <= 1'b0;
      cfg_det_eta     <= 16'd0;
      cfg_hdr_dmax    <= 3'd0;
      mf_ovf_flag     <= {DBD_NCAR{1'b0}};
      cfg_car_en      <= {DBD_NCAR{1'b0}};
      cfg_car_decim   <= {(DBD_NCAR * 3) {1'b0}};
      cfg_car_rolloff <= {(DBD_NCAR * 2) {1'b0}};
      cfg_car_uwsel   <= {(DBD_NCAR * DBD_UWSEL_W) {1'b0}};
      cfg_car_l0      <= {(DBD_NCAR * DBD_L0_W) {1'b0}};
      cfg_car_win     <= {(DBD_NCAR * DBD_WIN_W) {1'b0}};
      cfg_car_nco     <= {(DBD_NCAR * 32) {1'b0}};
      cfg_car_mfstep  <= {(DBD_NCAR * 32) {1'b0}};
      cfg_car_cps     <= {(DBD_NCAR * 24) {1'b0}};
      cfg_car_dueofs  <= {(DBD_NCAR * 24) {1'b0}};
      cfg_car_rbase   <= {(DBD_NCAR * 11) {1'b0}};
      cfg_car_rsize   <= {(DBD_NCAR * 12) {1'b0}};
      cfg_car_loop    <= {(DBD_NCAR * 8) {1'b0}};
      cfg_car_fdelay  <= {(DBD_NCAR * OUT_FDELAY_W) {1'b0}};
      cfg_vno_en      <= {DBD_NVNO{1'b0}};
      cfg_vno_quota   <= {(DBD_NVNO * DBD_QUOTA_W) {1'b0}};
      cfg_vno_quantum <= {(DBD_NVNO * DBD_QUANTUM_W) {1'b0}};
      cfg_vno_icap    <= {(DBD_NVNO * DBD_ITER_W) {1'b0}};
      ring_base       <= {(DBD_NVNO * (DBD_AXI_AW - 6)) {1'b0}};
      ring_log2       <= {(DBD_NVNO * OUT_LOG2_W) {1'b0}};
      ring_stride     <= {(DBD_NVNO * OUT_STRIDE_W) {1'b0}};
      ring_cons       <= {(DBD_NVNO * OUT_IDX_W) {1'b0}};
      vno_restart     <= {DBD_NVNO{1'b0}};
      irq             <= {DBD_NVNO{1'b0}};
      for (i = 0; i < DBD_NCAR; i = i + 1) ovf_count[i] <= {OUT_OVF_W{1'b0}};
      for (i = 0; i < DBD_NVNO; i = i + 1) begin
        vno_status[i] <= {OUT_ST_W{1'b0}};
        irq_mask[i]   <= {OUT_ST_W{1'b0}};
        icap_reg[i]   <= {DBD_ITER_W{1'b0}};
      end
    end else begin
      vno_restart <= {DBD_NVNO{1'b0}};

      // global
      if (wr_global && (global_word == OUT_REG_CTRL[7:2])) axi_stop <= reg_wdata[0];
      if (wr_global && (global_word == OUT_REG_DET_ETA[7:2])) cfg_det_eta <= reg_wdata[15:0];
      if (wr_global && (global_word == OUT_REG_HDR_DMAX[7:2])) cfg_hdr_dmax <= reg_wdata[2:0];
      mf_ovf_flag <= (mf_ovf_flag & ~((wr_global && (global_word == OUT_REG_MF_OVF[7:2])) ?
                                      reg_wdata[DBD_NCAR-1:0] : {DBD_NCAR{1'b0}})) | mf_ovf;

      // carriers
      for (i = 0; i < DBD_NCAR; i = i + 1) begin
        if (mf_ovf[i] && (ovf_count[i] != {OUT_OVF_W{1'b1}})) begin
          ovf_count[i] <= ovf_count[i] + 1'b1;
        end
        if (wr_car && (car_sel == i[DBD_CAR_W-1:0])) begin
          case (car_word)
            OUT_CAR_CTRL: begin
              cfg_car_en[i]                             <= reg_wdata[0];
              cfg_car_decim[i*3+:3]                     <= reg_wdata[3:1];
              cfg_car_rolloff[i*2+:2]                   <= reg_wdata[5:4];
              cfg_car_uwsel[i*DBD_UWSEL_W+:DBD_UWSEL_W] <= reg_wdata[7:6];
              cfg_car_l0[i*DBD_L0_W+:DBD_L0_W]          <= reg_wdata[14:8];
              cfg_car_win[i*DBD_WIN_W+:DBD_WIN_W]       <= reg_wdata[20:16];
              cfg_car_loop[i*8+:8]                      <= reg_wdata[31:24];
            end
            OUT_CAR_NCO:    cfg_car_nco[i*32+:32] <= reg_wdata;
            OUT_CAR_MFSTEP: cfg_car_mfstep[i*32+:32] <= reg_wdata;
            OUT_CAR_CPS:    cfg_car_cps[i*24+:24] <= reg_wdata[23:0];
            OUT_CAR_DUEOFS: cfg_car_dueofs[i*24+:24] <= reg_wdata[23:0];
            OUT_CAR_REGION: begin
              cfg_car_rbase[i*11+:11] <= reg_wdata[10:0];
              cfg_car_rsize[i*12+:12] <= reg_wdata[27:16];
            end
            OUT_CAR_FDELAY: begin
              cfg_car_fdelay[i*OUT_FDELAY_W+:OUT_FDELAY_W] <= reg_wdata[OUT_FDELAY_W-1:0];
            end
            default: ;
          endcase
        end
      end

      // VNOs
      for (i = 0; i < DBD_NVNO; i = i + 1) begin
        vno_status[i] <= (vno_status[i] &
                          ~((wr_vno && (vno_sel == i[DBD_VNO_W-1:0]) &&
                             (vno_word == OUT_VNO_STATUS)) ? reg_wdata[OUT_ST_W-1:0] :
                            {OUT_ST_W{1'b0}})) |
                         {set_drop[i], set_bus_error[i], set_record[i]};
        irq[i] <= |(vno_status[i] & irq_mask[i]);
        if (wr_vno && (vno_sel == i[DBD_VNO_W-1:0])) begin
          case (vno_word)
            OUT_VNO_CTRL: begin
              cfg_vno_en[i]  <= reg_wdata[0];
              vno_restart[i] <= reg_wdata[1];
            end
            OUT_VNO_IRQ_MASK: irq_mask[i] <= reg_wdata[OUT_ST_W-1:0];
            OUT_VNO_QUOTA: cfg_vno_quota[i*DBD_QUOTA_W+:DBD_QUOTA_W] <= reg_wdata[DBD_QUOTA_W-1:0];
            OUT_VNO_QUANTUM: begin
              cfg_vno_quantum[i*DBD_QUANTUM_W+:DBD_QUANTUM_W] <= reg_wdata[DBD_QUANTUM_W-1:0];
            end
            OUT_VNO_ICAP: begin
              icap_reg[i] <= reg_wdata[DBD_ITER_W-1:0];
              cfg_vno_icap[i*DBD_ITER_W+:DBD_ITER_W] <=
                  (reg_wdata[DBD_ITER_W-1:0] == {DBD_ITER_W{1'b0}}) ?
                  {{(DBD_ITER_W - 1) {1'b0}}, 1'b1} : reg_wdata[DBD_ITER_W-1:0];
            end
            OUT_RING_BASE: ring_base[i*(DBD_AXI_AW-6)+:(DBD_AXI_AW-6)] <= reg_wdata[31:6];
            OUT_RING_CFG: begin
              ring_log2[i*OUT_LOG2_W+:OUT_LOG2_W]       <= reg_wdata[3:0];
              ring_stride[i*OUT_STRIDE_W+:OUT_STRIDE_W] <= reg_wdata[15:8];
            end
            OUT_RING_CONS: ring_cons[i*OUT_IDX_W+:OUT_IDX_W] <= reg_wdata[15:0];
            default: ;
          endcase
        end
      end
    end
  end

endmodule
