// AXI4 write channels: address queue, data FIFO, response intake and idle state.
module dbd_out_axi (
    clk,
    rst_n,
    awq_push,
    awq_id,
    awq_addr,
    awq_len,
    wfifo_push,
    wfifo_data,
    wfifo_last,
    awq_room,
    wfifo_room,
    builder_idle,
    resp_valid,
    resp_vno,
    resp_err,
    axi_idle,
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
    m_axi_bready
);

  `include "dbd_defs.vh"
  `include "dbd_out_defs.vh"

  input wire clk;
  input wire rst_n;
  // from the builder
  input wire awq_push;
  input wire [DBD_AXI_IDW-1:0] awq_id;
  input wire [DBD_AXI_AW-1:0] awq_addr;
  input wire [3:0] awq_len;
  input wire wfifo_push;
  input wire [DBD_AXI_DW-1:0] wfifo_data;
  input wire wfifo_last;
  output reg awq_room;
  output reg wfifo_room;
  input wire builder_idle;
  // responses
  output wire resp_valid;
  output wire [DBD_VNO_W-1:0] resp_vno;
  output wire resp_err;
  output reg axi_idle;
  // AXI4 manager
  output reg [DBD_AXI_IDW-1:0] m_axi_awid;
  output reg [DBD_AXI_AW-1:0] m_axi_awaddr;
  output reg [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output reg m_axi_awvalid;
  input wire m_axi_awready;
  output reg [DBD_AXI_DW-1:0] m_axi_wdata;
  output wire [7:0] m_axi_wstrb;
  output reg m_axi_wlast;
  output reg m_axi_wvalid;
  input wire m_axi_wready;
  input wire [DBD_AXI_IDW-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output reg m_axi_bready;

  // The fixed fields are constants, so they count as driven from flops.
  assign m_axi_awsize  = OUT_AXI_SIZE;
  assign m_axi_awburst = OUT_AXI_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = OUT_AXI_CACHE;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_wstrb   = 8'hFF;

  // room for one more burst
  localparam [OUT_AWQ_AW:0] AWQ_ROOM_MAX = OUT_AWQ_DEPTH - 1;
  localparam [OUT_WFIFO_AW:0] WFIFO_ROOM_MAX = OUT_WFIFO_DEPTH - OUT_BURST_MAX - 1;

  // ADDRESS QUEUE
  reg [DBD_AXI_IDW-1:0] awq_id_mem[0:OUT_AWQ_DEPTH-1];
  reg [DBD_AXI_AW-1:0] awq_addr_mem[0:OUT_AWQ_DEPTH-1];
  reg [3:0] awq_len_mem[0:OUT_AWQ_DEPTH-1];
  reg [OUT_AWQ_AW-1:0] awq_wr;
  reg [OUT_AWQ_AW-1:0] awq_rd;
  reg [OUT_AWQ_AW:0] awq_count;

  wire aw_load = (awq_count != {(OUT_AWQ_AW + 1) {1'b0}}) && (!m_axi_awvalid || m_axi_awready);

  always @(posedge clk) begin
    if (awq_push) begin
      awq_id_mem[awq_wr]   <= awq_id;
      awq_addr_mem[awq_wr] <= awq_addr;
      awq_len_mem[awq_wr]  <= awq_len;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awq_wr        <= {OUT_AWQ_AW{1'b0}};
      awq_rd        <= {OUT_AWQ_AW{1'b0}};
      awq_count     <= {(OUT_AWQ_AW + 1) {1'b0}};
      awq_room      <= 1'b0;
      m_axi_awvalid <= 1'b0;
      m_axi_awid    <= {DBD_AXI_IDW{1'b0}};
      m_axi_awaddr  <= {DBD_AXI_AW{1'b0}};
      m_axi_awlen   <= 8'd0;
    end else begin
      if (awq_push) awq_wr <= awq_wr + 1'b1;
      if (aw_load) awq_rd <= awq_rd + 1'b1;
      awq_count <= awq_count + {{OUT_AWQ_AW{1'b0}}, awq_push} - {{OUT_AWQ_AW{1'b0}}, aw_load};
      awq_room  <= (awq_count + {{OUT_AWQ_AW{1'b0}}, awq_push}) < AWQ_ROOM_MAX;
      if (aw_load) begin
        m_axi_awvalid <= 1'b1;
        m_axi_awid    <= awq_id_mem[awq_rd];
        m_axi_awaddr  <= awq_addr_mem[awq_rd];
        m_axi_awlen   <= {4'd0, awq_len_mem[awq_rd]};
      end else if (m_axi_awready) begin
        m_axi_awvalid <= 1'b0;
      end
    end
  end

  // DATA FIFO
  // A burst's beats are released only once its last beat is in the FIFO, so a payload read
  // that waits for the LLR buffer port never opens a gap inside a burst on the W channel.
  reg [DBD_AXI_DW:0] wfifo_mem[0:OUT_WFIFO_DEPTH-1];
  reg [OUT_WFIFO_AW-1:0] wfifo_wr;
  reg [OUT_WFIFO_AW-1:0] wfifo_rd;
  reg [OUT_WFIFO_AW:0] wfifo_count;
  reg [OUT_WFIFO_AW:0] wfifo_bursts;  // complete bursts held
  wire wfifo_head_last = wfifo_mem[wfifo_rd][DBD_AXI_DW];

  wire w_load = (wfifo_bursts != {(OUT_WFIFO_AW + 1) {1'b0}}) && (!m_axi_wvalid || m_axi_wready);
  wire burst_in = wfifo_push && wfifo_last;
  wire burst_out = w_load && wfifo_head_last;

  always @(posedge clk) begin
    if (wfifo_push) wfifo_mem[wfifo_wr] <= {wfifo_last, wfifo_data};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wfifo_wr     <= {OUT_WFIFO_AW{1'b0}};
      wfifo_rd     <= {OUT_WFIFO_AW{1'b0}};
      wfifo_count  <= {(OUT_WFIFO_AW + 1) {1'b0}};
      wfifo_bursts <= {(OUT_WFIFO_AW + 1) {1'b0}};
      wfifo_room   <= 1'b0;
      m_axi_wvalid <= 1'b0;
      m_axi_wlast  <= 1'b0;
      m_axi_wdata  <= {DBD_AXI_DW{1'b0}};
    end else begin
      if (wfifo_push) wfifo_wr <= wfifo_wr + 1'b1;
      if (w_load) wfifo_rd <= wfifo_rd + 1'b1;
      wfifo_count <= wfifo_count + {{OUT_WFIFO_AW{1'b0}}, wfifo_push} -
                     {{OUT_WFIFO_AW{1'b0}}, w_load};
      wfifo_bursts <= wfifo_bursts + {{OUT_WFIFO_AW{1'b0}}, burst_in} -
                      {{OUT_WFIFO_AW{1'b0}}, burst_out};
      wfifo_room <= (wfifo_count + {{OUT_WFIFO_AW{1'b0}}, wfifo_push}) <= WFIFO_ROOM_MAX;
      if (w_load) begin
        m_axi_wvalid <= 1'b1;
        {m_axi_wlast, m_axi_wdata} <= wfifo_mem[wfifo_rd];
      end else if (m_axi_wready) begin
        m_axi_wvalid <= 1'b0;
      end
    end
  end

  // RESPONSES
  reg [7:0] bursts_open;  // addresses queued and not answered

  assign resp_valid = m_axi_bvalid && m_axi_bready;
  assign resp_vno   = m_axi_bid;
  assign resp_err   = m_axi_bresp[1];  // SLVERR or DECERR, EXOKAY is good

  wire unused_bresp_low = m_axi_bresp[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_bready <= 1'b0;
      bursts_open  <= 8'd0;
      axi_idle     <= 1'b1;
    end else begin
      m_axi_bready <= 1'b1;
      bursts_open <= bursts_open + {7'd0, awq_push} - {7'd0, resp_valid};
      axi_idle     <= builder_idle && !awq_push && !wfifo_push &&
                      (bursts_open == 8'd0) && (wfifo_count == {(OUT_WFIFO_AW + 1) {1'b0}}) &&
                      !m_axi_wvalid && !m_axi_awvalid;
    end
  end

endmodule
