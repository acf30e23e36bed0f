// APB AND CONFIGURATION BUS
logic psel, penable, pwrite;
logic [19:0] paddr;
logic [31:0] pwdata;
logic [3:0] pstrb;
logic [2:0] pprot;
logic [31:0] prdata;
logic pready, pslverr;
logic [DBD_CFG_AW-1:0] cfg_addr;
logic [31:0] cfg_wdata;
logic cfg_write;
logic cfg_mf_valid, cfg_btp_valid, cfg_det_valid, cfg_hdr_valid, cfg_ldpc_valid;
logic mf_cfg_ready, btp_cfg_ready, det_cfg_ready, hdr_cfg_ready, ldpc_cfg_ready;
logic [31:0] mf_cfg_rdata, btp_cfg_rdata, det_cfg_rdata, hdr_cfg_rdata, ldpc_cfg_rdata;
logic mf_cfg_err, btp_cfg_err, det_cfg_err, hdr_cfg_err, ldpc_cfg_err;

// REGISTER FIELDS
logic [7:0] cfg_car_en;
logic [23:0] cfg_car_decim;
logic [15:0] cfg_car_rolloff;
logic [15:0] cfg_car_uwsel;
logic [55:0] cfg_car_l0;
logic [39:0] cfg_car_win;
logic [255:0] cfg_car_nco;
logic [255:0] cfg_car_mfstep;
logic [191:0] cfg_car_cps;
logic [191:0] cfg_car_dueofs;
logic [87:0] cfg_car_rbase;
logic [95:0] cfg_car_rsize;
logic [63:0] cfg_car_loop;
logic [63:0] cfg_car_fdelay;
logic [7:0] cfg_vno_en;
logic [55:0] cfg_vno_quota;
logic [159:0] cfg_vno_quantum;
logic [47:0] cfg_vno_icap;
logic [15:0] cfg_det_eta;
logic [2:0] cfg_hdr_dmax;

// EVENTS FROM THE OTHER UNITS
logic det_evt0_valid, det_evt1_valid, hdr_evt_valid, btp_ooo_valid;
logic [2:0] det_evt0_vno, det_evt1_vno, hdr_evt_vno, btp_ooo_vno;
logic [3:0] det_evt0_code, det_evt1_code, hdr_evt_code;
logic [7:0] mf_ovf;

// AXI AND INTERRUPTS
logic [2:0] m_axi_awid;
logic [31:0] m_axi_awaddr;
logic [7:0] m_axi_awlen;
logic [2:0] m_axi_awsize;
logic [1:0] m_axi_awburst;
logic m_axi_awlock;
logic [3:0] m_axi_awcache;
logic [2:0] m_axi_awprot;
logic m_axi_awvalid, m_axi_awready;
logic [63:0] m_axi_wdata;
logic [7:0] m_axi_wstrb;
logic m_axi_wlast, m_axi_wvalid, m_axi_wready;
logic [2:0] m_axi_bid;
logic [1:0] m_axi_bresp;
logic m_axi_bvalid, m_axi_bready;
logic [7:0] irq;
