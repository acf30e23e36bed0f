// Logs the AXI port, the interrupts, det's engine events and the scheduler buses for the checks after simulation.
module dbd_port_log (
    input logic         clk,
    input logic         rst_n,
    // engine and stream events
    input logic         det_evt1_valid,
    input logic [  2:0] det_evt1_vno,
    input logic [  3:0] det_evt1_code,
    // admission, demapping, decoding
    input logic         hdr_adm_valid,
    input logic         sch_adm_ready,
    input logic [  2:0] hdr_adm_car,
    input logic [  2:0] hdr_adm_vno,
    input logic [ 10:0] hdr_adm_slot,
    input logic [  1:0] hdr_adm_sfn,
    input logic         sch_adm_valid,
    input logic         sch_adm_grant,
    input logic [  6:0] sch_adm_desc,
    input logic         dmp_end_valid,
    input logic [  6:0] dmp_end_desc,
    input logic [  1:0] dmp_end_code,
    input logic         sch_dec_valid,
    input logic         ldpc_dec_ready,
    input logic [  6:0] sch_dec_desc,
    input logic         ldpc_done_valid,
    input logic [  6:0] ldpc_done_desc,
    input logic [  5:0] ldpc_done_iters,
    input logic [ 19:0] ldpc_done_clocks,
    // AXI port and interrupts
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [  2:0] m_axi_awid,
    input logic [ 31:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [ 63:0] m_axi_wdata,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  2:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic [  7:0] irq
);

  // Nothing is written without +portlog=FILE.
  string path;
  int fd = 0;
  longint unsigned clock_count = 0;
  logic [7:0] irq_seen = '0;
  logic rst_seen = 1'b1;

  initial begin
    if ($value$plusargs("portlog=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) $display("FAIL port log: cannot open %s", path);
    end
  end

  final if (fd != 0) $fclose(fd);

  // Clock numbers match the testbench count: one per rising edge from the first.
  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (fd != 0) begin
      if (rst_n != rst_seen) $fdisplay(fd, "%0d RESET %0d", clock_count + 1, !rst_n);
      rst_seen <= rst_n;

      // DETECTOR
      if (det_evt1_valid) $fdisplay(fd, "%0d EVT1 %0d %0d", clock_count + 1, det_evt1_vno, det_evt1_code);

      // SCHEDULER
      if (hdr_adm_valid && sch_adm_ready)
        $fdisplay(fd, "%0d REQ %0d %0d %0d %0d", clock_count + 1, hdr_adm_car, hdr_adm_vno, hdr_adm_slot,
                  hdr_adm_sfn);
      if (sch_adm_valid) $fdisplay(fd, "%0d ADM %0d %0d", clock_count + 1, sch_adm_desc, sch_adm_grant);
      if (dmp_end_valid) $fdisplay(fd, "%0d DEND %0d %0d", clock_count + 1, dmp_end_desc, dmp_end_code);
      if (sch_dec_valid && ldpc_dec_ready) $fdisplay(fd, "%0d DEC %0d", clock_count + 1, sch_dec_desc);
      if (ldpc_done_valid)
        $fdisplay(fd, "%0d DONE %0d %0d %0d", clock_count + 1, ldpc_done_desc, ldpc_done_iters, ldpc_done_clocks);

      // AXI
      if (m_axi_awvalid && m_axi_awready)
        $fdisplay(fd, "%0d AW %0d %h %0d", clock_count + 1, m_axi_awid, m_axi_awaddr, m_axi_awlen);
      if (m_axi_wvalid && m_axi_wready) $fdisplay(fd, "%0d WD %h %0d", clock_count + 1, m_axi_wdata, m_axi_wlast);
      if (m_axi_bvalid && m_axi_bready) $fdisplay(fd, "%0d BR %0d %0d", clock_count + 1, m_axi_bid, m_axi_bresp);

      // INTERRUPTS
      if (irq !== irq_seen) $fdisplay(fd, "%0d IRQ %h", clock_count + 1, irq);
      irq_seen <= irq;
    end
  end

endmodule

bind dbd_top dbd_port_log port_log (.*);
