// APB4 slave: region decode, region 0 access strobe and table forwarding with timeout.
module dbd_out_apb (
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
    reg_access,
    reg_write,
    reg_addr,
    reg_wdata,
    reg_rdata,
    reg_err,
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
    ldpc_cfg_err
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
  output reg [31:0] prdata;
  output reg pready;
  output reg pslverr;
  // region 0 registers
  output wire reg_access;
  output wire reg_write;
  output wire [OUT_OFS_W-1:0] reg_addr;
  output wire [31:0] reg_wdata;
  input wire [31:0] reg_rdata;
  input wire reg_err;
  // configuration bus
  output reg [DBD_CFG_AW-1:0] cfg_addr;
  output reg [31:0] cfg_wdata;
  output reg cfg_write;
  output reg cfg_mf_valid;
  output reg cfg_btp_valid;
  output reg cfg_det_valid;
  output reg cfg_hdr_valid;
  output reg cfg_ldpc_valid;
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

  // DECODE
  reg [OUT_APB_W-1:0] apb_state;
  reg [OUT_TIMEOUT_W-1:0] wait_clocks;

  wire [OUT_REGION_W-1:0] region = paddr[DBD_APB_AW-1:OUT_OFS_W];
  wire access_start = (apb_state == OUT_APB_IDLE) && psel && penable;
  wire strobe_bad = pwrite && (pstrb != 4'b1111);
  wire region_regs = (region == OUT_REGION_REGS);
  wire region_table = (region >= OUT_REGION_MF) && (region <= OUT_REGION_LDPC);

  assign reg_access = access_start && region_regs && !strobe_bad;
  assign reg_write  = pwrite;
  assign reg_addr   = paddr[OUT_OFS_W-1:0];
  assign reg_wdata  = pwdata;

  // TABLE ANSWER
  wire any_valid = cfg_mf_valid || cfg_btp_valid || cfg_det_valid || cfg_hdr_valid ||
                   cfg_ldpc_valid;
  reg unit_ready;
  reg [31:0] unit_rdata;
  reg unit_err;

  always @(*) begin
    unit_ready = 1'b0;
    unit_rdata = 32'd0;
    unit_err   = 1'b0;
    if (cfg_mf_valid) begin
      unit_ready = mf_cfg_ready;
      unit_rdata = mf_cfg_rdata;
      unit_err   = mf_cfg_err;
    end else if (cfg_btp_valid) begin
      unit_ready = btp_cfg_ready;
      unit_rdata = btp_cfg_rdata;
      unit_err   = btp_cfg_err;
    end else if (cfg_det_valid) begin
      unit_ready = det_cfg_ready;
      unit_rdata = det_cfg_rdata;
      unit_err   = det_cfg_err;
    end else if (cfg_hdr_valid) begin
      unit_ready = hdr_cfg_ready;
      unit_rdata = hdr_cfg_rdata;
      unit_err   = hdr_cfg_err;
    end else if (cfg_ldpc_valid) begin
      unit_ready = ldpc_cfg_ready;
      unit_rdata = ldpc_cfg_rdata;
      unit_err   = ldpc_cfg_err;
    end
  end

  wire timeout = (wait_clocks == OUT_TIMEOUT[OUT_TIMEOUT_W-1:0] - 1'b1);

  // ACCESS SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_state      <= OUT_APB_IDLE;
      wait_clocks    <= {OUT_TIMEOUT_W{1'b0}};
      prdata         <= 32'd0;
      pready         <= 1'b0;
      pslverr        <= 1'b0;
      cfg_mf_valid   <= 1'b0;
      cfg_btp_valid  <= 1'b0;
      cfg_det_valid  <= 1'b0;
      cfg_hdr_valid  <= 1'b0;
      cfg_ldpc_valid <= 1'b0;
      cfg_write      <= 1'b0;
      cfg_addr       <= {DBD_CFG_AW{1'b0}};
      cfg_wdata      <= 32'd0;
    end else begin
      if (access_start) begin
        cfg_addr  <= paddr[OUT_OFS_W-1:2];
        cfg_wdata <= pwdata;
      end
      case (apb_state)
        OUT_APB_IDLE: begin
          if (access_start) begin
            if (region_table && !strobe_bad) begin
              cfg_write      <= pwrite;
              cfg_mf_valid   <= (region == OUT_REGION_MF);
              cfg_btp_valid  <= (region == OUT_REGION_BTP);
              cfg_det_valid  <= (region == OUT_REGION_DET);
              cfg_hdr_valid  <= (region == OUT_REGION_HDR);
              cfg_ldpc_valid <= (region == OUT_REGION_LDPC);
              wait_clocks    <= {OUT_TIMEOUT_W{1'b0}};
              apb_state      <= OUT_APB_WAIT;
            end else begin
              pready    <= 1'b1;
              pslverr   <= !reg_access || reg_err;
              prdata    <= (reg_access && !reg_err && !pwrite) ? reg_rdata : 32'd0;
              apb_state <= OUT_APB_RESP;
            end
          end
        end
        OUT_APB_WAIT: begin
          wait_clocks <= wait_clocks + 1'b1;
          if ((any_valid && unit_ready) || timeout) begin
            cfg_mf_valid   <= 1'b0;
            cfg_btp_valid  <= 1'b0;
            cfg_det_valid  <= 1'b0;
            cfg_hdr_valid  <= 1'b0;
            cfg_ldpc_valid <= 1'b0;
            pready         <= 1'b1;
            pslverr        <= !unit_ready || unit_err;
            prdata         <= (unit_ready && !unit_err && !cfg_write) ? unit_rdata : 32'd0;
            apb_state      <= OUT_APB_RESP;
          end
        end
        OUT_APB_RESP: begin
          pready    <= 1'b0;
          pslverr   <= 1'b0;
          prdata    <= 32'd0;
          apb_state <= OUT_APB_IDLE;
        end
        default: apb_state <= OUT_APB_IDLE;
      endcase
    end
  end

  wire [2:0] unused_prot = pprot;
  wire [1:0] unused_addr_low = paddr[1:0];

endmodule
