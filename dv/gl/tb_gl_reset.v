// Gate-level reset check of dbd_top from unknown initial state.
`timescale 1ns / 1ps
module tb_gl_reset;

  localparam HALF_PERIOD = 6.25;
  localparam RESET_CLOCKS = 8;
  localparam SYNC_CLOCKS = 2;  // clocks after release in which the outputs still read as in reset
  localparam CHECK_CLOCKS = 64;
  localparam ACCESS_LIMIT = 64;
  localparam [31:0] ID_VALUE = 32'h4442_4d01;

  // CLOCK AND RESET
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // APB
  reg psel = 1'b0;
  reg penable = 1'b0;
  reg [19:0] paddr = 20'd0;

  // OUTPUTS
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire [2:0] m_axi_awid;
  wire [31:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  wire [63:0] m_axi_wdata;
  wire [7:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [7:0] irq;

  dbd_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (1'b0),
      .adc_i        (16'd0),
      .adc_q        (16'd0),
      .tmr_timestamp(48'd0),
      .tmr_sf_strobe(1'b0),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (1'b0),
      .paddr        (paddr),
      .pwdata       (32'd0),
      .pstrb        (4'd0),
      .pprot        (3'd0),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b0),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b0),
      .m_axi_bid    (3'd0),
      .m_axi_bresp  (2'd0),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .irq          (irq)
  );

  // CONTROL OUTPUTS
  // Address, data, ID, length and last are qualified by their valid and are not listed.
  wire [12:0] control = {pready, pslverr, m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq};
  wire [3:0] handshakes = {pready, m_axi_awvalid, m_axi_wvalid, m_axi_bready};
  wire [12:0] fixed = {m_axi_awsize, m_axi_awburst, m_axi_awlock, m_axi_awcache, m_axi_awprot};
  localparam [12:0] FIXED_VALUE = {3'd3, 2'b01, 1'b0, 4'b0010, 3'b000};

  integer errors = 0;
  integer clock;

  task check_known(input [8*16-1:0] phase, input integer at);
    begin
      if (^control === 1'bx) begin
        errors = errors + 1;
        if (errors <= 20)
          $display("tb_gl_reset: %0s clock %0d: pready %b pslverr %b awvalid %b wvalid %b bready %b irq %b",
                   phase, at, pready, pslverr, m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq);
      end
    end
  endtask

  task check_idle(input [8*16-1:0] phase, input integer at);
    begin
      if (handshakes !== 4'b0000) begin
        errors = errors + 1;
        if (errors <= 20)
          $display("tb_gl_reset: %0s clock %0d: pready %b awvalid %b wvalid %b bready %b, expected all low",
                   phase, at, pready, m_axi_awvalid, m_axi_wvalid, m_axi_bready);
      end
    end
  endtask

  // SEQUENCE
  // Reset is low from time zero, so every flop starts unknown and only the asynchronous
  // clears, not an earlier clock edge, bring the control state to its reset value.
  reg [31:0] id;
  integer waited;

  initial begin
    for (clock = 0; clock < RESET_CLOCKS; clock = clock + 1) begin
      @(negedge clk);
      check_known("in reset", clock);
      check_idle("in reset", clock);
    end
    rst_n = 1'b1;

    for (clock = 0; clock < CHECK_CLOCKS; clock = clock + 1) begin
      @(negedge clk);
      check_known("after reset", clock);
      if (clock < SYNC_CLOCKS) check_idle("after reset", clock);
      if (fixed !== FIXED_VALUE) begin
        errors = errors + 1;
        if (errors <= 20) $display("tb_gl_reset: after reset clock %0d: AXI constant fields %b", clock, fixed);
      end
    end

    // ID READ
    psel = 1'b1;
    paddr = 20'h00000;
    @(negedge clk);
    penable = 1'b1;
    waited = 0;
    @(negedge clk);
    while (pready !== 1'b1 && waited < ACCESS_LIMIT) begin
      check_known("ID read", waited);
      waited = waited + 1;
      @(negedge clk);
    end
    id = prdata;
    if (pready !== 1'b1 || pslverr !== 1'b0 || id !== ID_VALUE) begin
      errors = errors + 1;
      $display("tb_gl_reset: ID read: pready %b pslverr %b data %h, expected %h", pready, pslverr, id, ID_VALUE);
    end
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    check_known("after ID read", 0);

    if (errors == 0) begin
      $display("PASS gl_reset dbd_top: control outputs known in reset and for %0d clocks after, ID read back",
               CHECK_CLOCKS);
      $finish;
    end
    $display("FAIL gl_reset dbd_top: %0d errors", errors);
    $fatal(1);
  end

endmodule
