// Top-level testbench: model stimulus in, AXI records and statistics checked.
`timescale 1ns / 1ps
module tb_top;
  import dbd_vector_pkg::chomp;
  import dbd_vector_pkg::count_fields;

  localparam int NVNO = 8;
  localparam real CLK_HALF_NS = 6.25;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #(CLK_HALF_NS) clk = ~clk;

  // Reset falls before the first clock edge, so the asynchronous clears act at once instead of
  // leaving the synchronizer at its random initial value until the first edge.
  initial #1 rst_n = 1'b0;

  // DUT PORTS
  logic        adc_valid;
  logic [15:0] adc_i;
  logic [15:0] adc_q;
  logic [47:0] tmr_timestamp;
  logic        tmr_sf_strobe;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [19:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic [ 2:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic        m_axi_awlock;
  logic [ 3:0] m_axi_awcache;
  logic [ 2:0] m_axi_awprot;
  logic        m_axi_awvalid;
  logic        m_axi_awready;
  logic [63:0] m_axi_wdata;
  logic [ 7:0] m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_wvalid;
  logic        m_axi_wready;
  logic [ 2:0] m_axi_bid;
  logic [ 1:0] m_axi_bresp;
  logic        m_axi_bvalid;
  logic        m_axi_bready;
  logic [ 7:0] irq;

  dbd_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_i        (adc_i),
      .adc_q        (adc_q),
      .tmr_timestamp(tmr_timestamp),
      .tmr_sf_strobe(tmr_sf_strobe),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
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
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .irq          (irq)
  );

  dbd_axi_mem memory (
      .clk    (clk),
      .rst_n  (rst_n),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready)
  );

  // ADC, TIMING SOURCE AND APB MANAGER
  logic sample_tick;
  logic sample_mark;

  dbd_adc_bfm adc (
      .clk        (clk),
      .adc_valid  (adc_valid),
      .adc_i      (adc_i),
      .adc_q      (adc_q),
      .sample_tick(sample_tick),
      .sample_mark(sample_mark)
  );

  dbd_timer_bfm timer (
      .clk        (clk),
      .sample_tick(sample_tick),
      .sample_mark(sample_mark),
      .timestamp  (tmr_timestamp),
      .sf_strobe  (tmr_sf_strobe)
  );

  dbd_apb_bfm apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  // BOOKKEEPING
  string       vectors;
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned clock_count = 0;
  longint unsigned watchdog_limit = 0;
  int          software_log = 0;  // APB accesses for the checks run after simulation, with +portlog
  int unsigned poll_vno = 0;

  always @(posedge clk) clock_count <= clock_count + 1;

  function automatic void fail(string text);
    $display("FAIL tb_top: %s (clock %0d)", text, clock_count);
    errors++;
  endfunction

  // VECTOR LINES
  // Vector files are read a line at a time, because $fscanf runs on into the next line when one is short.
  // A line must hold exactly the fields of its format, each one whole. A bad line fails the run and is not
  // acted on, so no field is left at an old value.
  function automatic bit line_fields(input string file, input int number, input string line, input int parsed,
                                     input string format);
    string problem = dbd_vector_pkg::field_problem(line, parsed, format);
    if (problem == "") return 1;
    fail($sformatf("%s line %0d: %s: %s", file, number, problem, chomp(line)));
    return 0;
  endfunction

  // WATCHDOG
  // The limit is the stimulus length plus DRAIN_CLOCKS unless +watchdog= sets it.
  localparam longint unsigned DRAIN_CLOCKS = 400_000;
  always @(posedge clk) begin
    if (watchdog_limit != 0 && clock_count > watchdog_limit) begin
      $display("FAIL tb_top: cycle watchdog expired at clock %0d", clock_count);
      $finish;
    end
    if (clock_count % 100_000 == 0 && clock_count != 0) begin
      $display("tb_top: clock %0d", clock_count);
      $fflush();
    end
  end

  function automatic longint unsigned count_lines(string path);
    int fd;
    string line;
    longint unsigned lines = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fgets(line, fd)) lines++;
    $fclose(fd);
    return lines;
  endfunction

  // The memory takes each VNO's ring from the registers as written, so a write to a ring that
  // software has moved away from fails.
  function automatic void follow_ring(input logic [19:0] addr, input logic [31:0] data);
    int unsigned v;
    if (addr < 20'h00400 || addr >= 20'h00600) return;
    v = (addr - 20'h00400) >> 6;
    case (addr[5:0])
      6'h18: memory.ring_base[v] = data & ~32'h3f;
      6'h1c: memory.ring_bytes[v] = (1 << data[3:0]) * data[15:8] * 64;
      default: ;
    endcase
  endfunction

  // Called in the clock edge that releases reset, so the setup phase is in the first clock after
  // reset and the access waits for the block to leave its internal reset.
  task automatic read_id();
    logic [31:0] id;
    apb.lead_clocks = 0;
    apb.read(20'h00000, id);
    apb.lead_clocks = 1;
    checks++;
    if (id !== 32'h4442_4d01) fail($sformatf("ID register %h", id));
  endtask

  // A scenario may aim one read after power-on at a clock (power_on.txt: clock, address, value, mask), and
  // otherwise ID is read with its setup phase in clock 1.
  task automatic power_on_access();
    int fd;
    string line;
    int unsigned at, a, d, m;
    fd = $fopen({vectors, "/power_on.txt"}, "r");
    if (fd == 0) begin
      read_id();
      return;
    end
    if (!$fgets(line, fd)) fail("power_on.txt holds no access");
    else if (line_fields("power_on.txt", 1, line, $sscanf(line, "%h %h %h %h", at, a, d, m), "%h %h %h %h"))
      reset_access(1'b0, at, a[19:0], d, m);
    $fclose(fd);
  endtask

  // TIME BASE
  // A scenario that starts the time base elsewhere than zero gives the first line's timestamp.
  task automatic load_time_base();
    int fd;
    int lines = 0;
    int number = 0;
    string line;
    logic [47:0] value;
    fd = $fopen({vectors, "/timestamp.txt"}, "r");
    if (fd == 0) return;
    while ($fgets(line, fd)) begin
      number++;
      if (count_fields(line) == 0) continue;
      lines++;
      if (lines > 1) fail($sformatf("timestamp.txt line %0d: more than one value: %s", number, chomp(line)));
      else if (line_fields("timestamp.txt", number, line, $sscanf(line, "%h", value), "%h")) timer.load(value);
    end
    $fclose(fd);
    if (lines == 0) fail("timestamp.txt holds no value");
  endtask

  // INTERRUPT AND PORT HISTORY
  // Clock t is the clock that ends with the rising edge at which clock_count reads t. A register write
  // takes effect at the end of its first access clock C, and irq shows a status or mask change from the
  // second clock after the clock of the change (datapath note, interrupts).
  localparam int HIST = 4096;
  logic [7:0] irq_hist[HIST];
  longint unsigned apb_access_clock = 0;  // first access clock of the latest APB access
  bit apb_in_setup = 1'b0;
  int unsigned b_count[NVNO];  // write responses per ID
  longint unsigned b_clock[NVNO];  // clock of the latest write response per ID
  logic [7:0] irq_allowed = 8'hff;  // lines that may be high, from IRQALLOW
  logic [7:0] irq_reported = 8'h00;

  initial for (int v = 0; v < NVNO; v++) begin
    b_count[v] = 0;
    b_clock[v] = 0;
  end

  always @(posedge clk) begin
    irq_hist[clock_count%HIST] <= irq;
    if (psel && penable && apb_in_setup) apb_access_clock <= clock_count;
    apb_in_setup <= psel && !penable;
    if (m_axi_bvalid && m_axi_bready) begin
      b_count[m_axi_bid] <= b_count[m_axi_bid] + 1;
      b_clock[m_axi_bid] <= clock_count;
    end
    if (rst_n && (irq & ~irq_allowed & ~irq_reported) != 0) begin
      fail($sformatf("irq %h with only %h allowed", irq, irq_allowed));
      irq_reported <= irq_reported | (irq & ~irq_allowed);
    end
  end

  // Waits until the history holds the clock.
  task automatic wait_clock(input longint unsigned t);
    while (clock_count <= t + 1) @(posedge clk);
  endtask

  // A register write, with irq checked in the clock after its first access clock (unchanged) and in
  // the 8 clocks from the second one (the new value).
  task automatic write_irq(input logic [19:0] addr, input logic [31:0] data, input logic [7:0] irq_before,
                           input logic [7:0] irq_after);
    logic error;
    longint unsigned c;
    apb.write(addr, data, 1'b0, error);
    c = apb_access_clock;
    wait_clock(c + 9);
    checks++;
    if (irq_hist[(c+1)%HIST] !== irq_before)
      fail($sformatf("write %h = %h in clock %0d: irq %h in the next clock, expected %h", addr, data, c,
                     irq_hist[(c+1)%HIST], irq_before));
    for (longint unsigned t = c + 2; t <= c + 9; t++) begin
      checks++;
      if (irq_hist[t%HIST] !== irq_after) begin
        fail($sformatf("write %h = %h in clock %0d: irq %h in clock %0d after it, expected %h", addr, data, c,
                       irq_hist[t%HIST], t - c, irq_after));
        break;
      end
    end
  endtask

  // Polls a register until it matches under the mask.
  task automatic poll(input logic [19:0] addr, input logic [31:0] data, input logic [31:0] mask);
    logic [31:0] rdata;
    longint unsigned start = clock_count;
    checks++;
    forever begin
      apb.read(addr, rdata);
      if ((rdata & mask) === (data & mask)) break;
      if (clock_count - start > DRAIN_CLOCKS) begin
        fail($sformatf("register %h still %h after %0d clocks, waiting for %h under %h", addr, rdata,
                       DRAIN_CLOCKS, data, mask));
        break;
      end
      repeat (8) @(posedge clk);
    end
  endtask

  // ACCESS AFTER A RESET
  // Clock 1 is the first clock with rst_n high. pready must stay low in clocks 1 and 2, and a region 0
  // access must answer in the second clock of its access phase.
  int unsigned reset_high_clocks = 0;  // clocks with rst_n high since the latest reset, saturating
  longint unsigned reset_clock_one = 0;  // clock 1 of the latest reset
  longint unsigned apb_ready_clock = 0;  // clock in which the latest APB access completed

  always @(posedge clk) begin
    if (!rst_n) reset_high_clocks <= 0;
    else if (reset_high_clocks < 16) reset_high_clocks <= reset_high_clocks + 1;
    if (rst_n && reset_high_clocks == 0) reset_clock_one <= clock_count;
    if (rst_n && reset_high_clocks < 2 && pready !== 1'b0)
      fail($sformatf("pready %b in clock %0d after the reset", pready, reset_high_clocks + 1));
    if (psel && penable && pready) apb_ready_clock <= clock_count;
  end

  // Called in the clock edge that releases reset. The access phase is aimed at clock at, and the clock in
  // which it lands is checked against the reset as seen on rst_n.
  task automatic reset_access(input bit write, input int unsigned at, input logic [19:0] addr,
                              input logic [31:0] data, input logic [31:0] mask);
    logic [31:0] rdata;
    logic error;
    longint unsigned landed;
    if (at < 2) begin
      fail($sformatf("access phase aimed at clock %0d after the reset, before any setup phase", at));
      return;
    end
    apb.lead_clocks = at - 2;
    apb.transfer(write, addr, data, 4'hf, rdata, error);
    apb.lead_clocks = 1;
    // the clocks of the access are stored at the edge on which the transfer returns
    @(negedge clk);
    landed = apb_access_clock - reset_clock_one + 1;
    checks++;
    if (landed != at) fail($sformatf("access to %h after the reset: access phase in clock %0d, aimed at %0d", addr,
                                     landed, at));
    checks++;
    if (apb_ready_clock != apb_access_clock + 1)
      fail($sformatf("access to %h in clock %0d after the reset: pready in access clock %0d, expected 2", addr, landed,
                     apb_ready_clock - apb_access_clock + 1));
    checks++;
    if (error !== 1'b0) fail($sformatf("access to %h in clock %0d after the reset: PSLVERR", addr, landed));
    if (write && error === 1'b0) follow_ring(addr, data);
    if (!write) begin
      checks++;
      if ((rdata & mask) !== (data & mask))
        fail($sformatf("read %h in clock %0d after the reset = %h, expected %h under %h", addr, landed, rdata, data,
                       mask));
    end
    if (write) $display("tb_top: write %h with its access phase in clock %0d after the reset", addr, landed);
    else $display("tb_top: read %h with its access phase in clock %0d after the reset", addr, landed);
  endtask

  // WRITE AIMED AT A SUPERFRAME STROBE
  // ADC line n is driven on the edge that ends clock first_clock + n, so a strobe on it is taken at the port
  // in clock P = first_clock + n + 1. The write's first access clock is aimed at P + j, and both clocks are
  // checked against the ports once the strobe has passed. Gap clocks would move P, so the op refuses them.
  longint unsigned strobe_clock = 0;  // clock of the latest strobe taken at the port

  always @(posedge clk) if (rst_n && adc_valid && tmr_sf_strobe) strobe_clock <= clock_count;

  // Waits until a transfer started with no lead clocks has its first access clock at P + j, and returns P in p.
  // It leaves aimed clear when that clock cannot be reached.
  task automatic aim_at_strobe(input string what, input longint unsigned line, input int j, output longint p,
                               output bit aimed);
    aimed = 1'b0;
    if (adc.gap_percent != 0) begin
      fail($sformatf("%s aimed at the strobe of ADC line %0h in a run with gap clocks", what, line));
      return;
    end
    p = longint'(adc.first_clock + line + 1);
    @(posedge clk);
    if (longint'(clock_count) + 2 > p + j) begin
      fail($sformatf("%s aimed at clock %0d of the strobe of ADC line %0h, reached only in clock %0d", what, j,
                     line, clock_count));
      return;
    end
    while (longint'(clock_count) + 2 < p + j) @(posedge clk);
    aimed = 1'b1;
  endtask

  task automatic check_strobe(input longint p, input longint unsigned line);
    wait_clock(p + 2);
    checks++;
    if (longint'(strobe_clock) != p)
      fail($sformatf("no strobe taken in clock %0d (ADC line %0h), the latest in clock %0d", p, line, strobe_clock));
  endtask

  task automatic write_at_strobe(input longint unsigned line, input logic [19:0] addr, input logic [31:0] data,
                                 input int j, input bit expect_error);
    logic [31:0] rdata;
    logic error;
    longint p, c;
    bit aimed;
    aim_at_strobe($sformatf("write %h", addr), line, j, p, aimed);
    if (!aimed) return;
    apb.lead_clocks = 0;
    apb.transfer(1'b1, addr, data, 4'hf, rdata, error);
    apb.lead_clocks = 1;
    c = longint'(apb_access_clock);
    check_strobe(p, line);
    checks++;
    if (c != p + j)
      fail($sformatf("write %h: first access clock P%s%0d, aimed at P%s%0d", addr, c >= p ? "+" : "-",
                     c >= p ? c - p : p - c, j >= 0 ? "+" : "-", j >= 0 ? j : -j));
    checks++;
    if (error !== expect_error)
      fail($sformatf("write %h = %h in clock P%s%0d of a strobe: PSLVERR %b, expected %b", addr, data,
                     j >= 0 ? "+" : "-", j >= 0 ? j : -j, error, expect_error));
    $display("tb_top: write %h = %h with its first access clock at P%s%0d of the strobe in clock %0d, PSLVERR %b",
             addr, data, c >= p ? "+" : "-", c >= p ? c - p : p - c, p, error);
  endtask

  // CARRIER DISABLE PULSE
  // CAR_CTRL is written with EN clear, its first access clock aimed at P + j of the strobe on ADC line l as in
  // write_at_strobe, and written back with EN set so that its first access clock comes `clocks` later. EN is
  // then low for exactly `clocks` clocks. Two region 0 accesses cannot start closer than 3 clocks apart.
  task automatic pulse_at_strobe(input longint unsigned line, input logic [19:0] addr, input logic [31:0] low,
                                 input logic [31:0] high, input int j, input int clocks);
    logic [31:0] rdata;
    logic error[2];
    longint p, c0, c1;
    bit aimed;
    if (clocks < 3) begin
      fail($sformatf("pulse of %h for %0d clocks, 3 at least", addr, clocks));
      return;
    end
    aim_at_strobe($sformatf("pulse of %h", addr), line, j, p, aimed);
    if (!aimed) return;
    apb.lead_clocks = 0;
    apb.transfer(1'b1, addr, low, 4'hf, rdata, error[0]);
    c0 = longint'(apb_access_clock);
    apb.lead_clocks = clocks - 3;
    apb.transfer(1'b1, addr, high, 4'hf, rdata, error[1]);
    apb.lead_clocks = 1;
    c1 = longint'(apb_access_clock);
    check_strobe(p, line);
    checks++;
    if (c0 != p + j || c1 != c0 + clocks)
      fail($sformatf("pulse of %h: first access clocks P%s%0d and %0d later, aimed at P%s%0d and %0d later", addr,
                     c0 >= p ? "+" : "-", c0 >= p ? c0 - p : p - c0, c1 - c0, j >= 0 ? "+" : "-", j >= 0 ? j : -j,
                     clocks));
    checks++;
    if (error[0] !== 1'b0 || error[1] !== 1'b0) fail($sformatf("pulse of %h: PSLVERR", addr));
    $display("tb_top: %h low for %0d clocks from its first access clock at P+%0d of the strobe in clock %0d", addr,
             c1 - c0, c0 - p, p);
  endtask

  // SWEEP OF A WRITE AROUND THE STATUS SET OF A RECORD
  // The record's write responses are held (HOLD) until the op releases them, and the op starts a write of
  // VNO_STATUS or VNO_IRQ_MASK of the same VNO a chosen number of clocks after the release. The clock S
  // in which the record sets RECORD is found from irq: every clock S that the status read at the end and
  // irq[v] from the release to 40 clocks after the write fit under the rules of the specification (status
  // clear and set in one clock leave the bit set, irq one clock after the status or mask) is a candidate.
  // The first sweep of a run is the calibration: it must fix S alone, which gives the distance L from the
  // last write response to S. Every later sweep takes S as its last response plus L, aims the write at
  // S + j and fails if that S does not fit what was seen.
  localparam int SWEEP_LEAD = 30;  // clocks from the op to the release of the held responses
  bit sweep_calibrated = 0;
  longint sweep_l;  // S less the clock of the record's last write response
  longint sweep_r;  // last write response less the release clock
  longint sweep_e;  // first access clock less the release clock and the clocks waited
  bit sweep_hit[string];

  // Whether irq[v] from clock from + 1 to clock to, and the status read after, fit a set of status bit b in
  // clock s and the write of data to VNO_STATUS or VNO_IRQ_MASK in clock c; the status read is compared on
  // the bits of cmp only.
  function automatic bit sweep_fits_bit(input int unsigned v, input int unsigned b, input logic [2:0] cmp,
                                        input longint s, input longint c, input bit is_mask, input logic [2:0] data,
                                        input logic [2:0] status0, input logic [2:0] mask0, input longint from,
                                        input longint to, input logic [2:0] status_end);
    logic [2:0] status = status0;
    logic [2:0] mask = mask0;
    for (longint t = from; t < to; t++) begin
      // irq in clock t + 1 is the OR of status and mask as they stand in clock t
      if (irq_hist[(t+1)%HIST][v] !== |(status & mask)) return 0;
      if (!is_mask && t == c) status = status & ~data;
      if (t == s) status[b] = 1'b1;
      if (is_mask && t == c) mask = data;
    end
    return (status & cmp) === (status_end & cmp);
  endfunction

  function automatic bit sweep_fits(input int unsigned v, input longint s, input longint c, input bit is_mask,
                                    input logic [2:0] data, input logic [2:0] status0, input logic [2:0] mask0,
                                    input longint from, input longint to, input logic [2:0] status_end);
    return sweep_fits_bit(v, 0, 3'b111, s, c, is_mask, data, status0, mask0, from, to, status_end);
  endfunction

  function automatic string irq_edges(input int unsigned v, input longint from, input longint to, input longint c);
    string text = "";
    for (longint t = from + 1; t <= to; t++)
      if (irq_hist[t%HIST][v] !== irq_hist[(t-1)%HIST][v])
        text = {text, $sformatf(" %s at C%s%0d", irq_hist[t%HIST][v] ? "rise" : "fall", t >= c ? "+" : "-",
                                t >= c ? t - c : c - t)};
    return text == "" ? " none" : text;
  endfunction

  task automatic sweep(input int unsigned v, input int unsigned n, input logic [19:0] addr, input logic [31:0] data,
                       input int j);
    logic [31:0] rdata;
    logic [31:0] status0;
    logic [31:0] mask0;
    logic [31:0] status1;
    logic error;
    int unsigned b0;
    longint t0, c, b_last, s_pred, wait_clocks, to, fits, first_fit;
    bit is_mask;
    string key;
    string name;
    is_mask = addr[5:0] == 6'h08;
    // a conditional of two literals pads the shorter one, so the name is assigned in branches
    if (is_mask) name = "VNO_IRQ_MASK";
    else name = "VNO_STATUS";
    while (memory.pending(v) < n || !memory.all_due(v)) @(posedge clk);
    apb.read(20'h00404 + v * 20'h40, status0);
    apb.read(20'h00408 + v * 20'h40, mask0);
    @(posedge clk);
    b0 = b_count[v];
    t0 = clock_count + 1;
    memory.stall_until[v] = memory.clock_count + SWEEP_LEAD;
    wait_clocks = sweep_calibrated ? sweep_r + sweep_l + j - sweep_e : SWEEP_LEAD + n + 40;
    if (wait_clocks < 0) wait_clocks = 0;
    repeat (wait_clocks) @(posedge clk);
    apb.lead_clocks = 0;
    apb.transfer(1'b1, addr, data, 4'hf, rdata, error);
    apb.lead_clocks = 1;
    c = apb_access_clock;
    checks++;
    if (error !== 1'b0) fail($sformatf("sweep write %h: PSLVERR", addr));
    while (b_count[v] < b0 + n) @(posedge clk);
    b_last = b_clock[v];
    to = ((c > b_last) ? c : b_last) + 40;
    wait_clock(to + 8);
    apb.read(20'h00404 + v * 20'h40, status1);
    memory.stall_until[v] = '1;

    fits = 0;
    first_fit = -1;
    for (longint s = t0; s + 3 <= to; s++) begin
      if (sweep_fits(v, s, c, is_mask, data[2:0], status0[2:0], mask0[2:0], t0, to, status1[2:0])) begin
        if (fits == 0) first_fit = s;
        fits++;
      end
    end
    checks++;
    if (!sweep_calibrated) begin
      if (fits != 1) begin
        fail($sformatf("sweep calibration, VNO %0d: %0d set clocks fit, irq%s, status %h then %h", v, fits,
                       irq_edges(v, t0, to, c), status0, status1));
        return;
      end
      sweep_l = first_fit - b_last;
      sweep_r = b_last - t0;
      sweep_e = c - t0 - wait_clocks;
      sweep_calibrated = 1;
      $display("tb_top: sweep calibration, VNO %0d: RECORD set %0d clocks after the last write response", v,
               sweep_l);
      return;
    end
    s_pred = b_last + sweep_l;
    if (!sweep_fits(v, s_pred, c, is_mask, data[2:0], status0[2:0], mask0[2:0], t0, to, status1[2:0])) begin
      fail($sformatf({"sweep, VNO %0d: %s %h written in clock C = S%s%0d, irq%s, status %h then %h",
                      " (%0d set clocks fit%s)"}, v, name, data, c >= s_pred ? "+" : "-",
                     c >= s_pred ? c - s_pred : s_pred - c, irq_edges(v, t0, to, c), status0, status1, fits,
                     fits != 0 ? $sformatf(", the first at S%s%0d", first_fit >= s_pred ? "+" : "-",
                                           first_fit >= s_pred ? first_fit - s_pred : s_pred - first_fit) : ""));
      return;
    end
    key = $sformatf("%0d %0d %0d %0d", is_mask, data[2:0], status0[0], c - s_pred);
    sweep_hit[key] = 1;
    $display("%s", $sformatf({"tb_top: sweep VNO %0d: %s %h in clock C = S%s%0d (aimed at %0d), RECORD %0d before,",
                              " status %h after, irq%s"}, v, name, data, c >= s_pred ? "+" : "-",
             c >= s_pred ? c - s_pred : s_pred - c, j, status0[0], status1, irq_edges(v, t0, to, c)));
  endtask

  // SWEEP OF A WRITE AROUND THE SET OF ANY STATUS BIT
  // As SWEEP, for status bit b (0 RECORD, 1 BUS_ERROR, 2 DROP) and one of two references for the clock S of
  // the set:
  // * kind 0, held responses: the n held write responses of a record of VNO v are released SWEEP_LEAD
  //   clocks after the op starts, and S is the last of them plus L (BUS_ERROR set by an error response that
  //   the memory model injects with BERR);
  // * kind 1, stimulus: S is the clock of the ADC line of the latest T op plus L (a drop whose clock the
  //   stimulus alone fixes, such as a window with no burst).
  // The first sweep of each kind and bit calibrates L: the mask enables b and b is clear, so irq[v] rises;
  // the write comes 20 clocks after the rise and exactly one S must fit. Every later sweep aims the write's
  // first access clock C at S + j and fails unless the calibrated S fits irq[v] from before S to 40 clocks
  // after the later of C and S, and the status read after it on the bits of cmp, under the rules of SWEEP.
  bit ev_calibrated[6];
  longint ev_l[6];  // S less the reference clock
  longint ev_r[6];  // last write response less the release clock (kind 0)
  longint ev_e[6];  // first access clock less the clock in which the transfer starts
  longint unsigned last_t_line = 0;  // ADC line of the latest T op
  bit ev_hit[string];
  logic [7:0] irq_fix_mask = 8'h00;  // lines that must stay at irq_fix_value, from IRQFIX
  logic [7:0] irq_fix_value = 8'h00;
  bit irq_fix_reported = 1'b0;

  initial for (int k = 0; k < 6; k++) ev_calibrated[k] = 0;

  always @(posedge clk) begin
    if (rst_n && !irq_fix_reported && ((irq ^ irq_fix_value) & irq_fix_mask) != 0) begin
      fail($sformatf("irq %h moved, lines %h held at %h", irq, irq_fix_mask, irq_fix_value));
      irq_fix_reported <= 1'b1;
    end
  end

  task automatic sweep_event(input int unsigned kind, input int unsigned v, input int unsigned n,
                             input int unsigned b, input logic [2:0] cmp, input logic [19:0] addr,
                             input logic [31:0] data, input int j);
    logic [31:0] rdata;
    logic [31:0] status0;
    logic [31:0] mask0;
    logic [31:0] status1;
    logic error;
    int unsigned b0;
    int unsigned slot;
    longint t0, c, ref_clock, s_pred, x, to, from, fits, first_fit, rise;
    bit is_mask;
    string name;
    is_mask = addr[5:0] == 6'h08;
    if (is_mask) name = "VNO_IRQ_MASK";
    else name = "VNO_STATUS";
    slot = kind * 3 + b;
    if (kind == 0) while (memory.pending(v) < n || !memory.all_due(v)) @(posedge clk);
    apb.read(20'h00404 + v * 20'h40, status0);
    apb.read(20'h00408 + v * 20'h40, mask0);
    @(posedge clk);
    t0 = clock_count + 1;
    b0 = b_count[v];
    ref_clock = (kind == 0) ? t0 + ev_r[slot] : adc.first_clock + last_t_line;
    if (kind == 0) memory.stall_until[v] = memory.clock_count + SWEEP_LEAD;
    rise = -1;
    if (!ev_calibrated[slot]) begin
      checks++;
      if (status0[b] !== 1'b0 || mask0[b] !== 1'b1 || is_mask) begin
        fail($sformatf("sweep calibration, VNO %0d bit %0d: status %h, mask %h, a status write needed", v, b,
                       status0, mask0));
        return;
      end
      while (irq[v] !== 1'b1 && clock_count < t0 + 4000) @(posedge clk);
      if (irq[v] !== 1'b1) begin
        fail($sformatf("sweep calibration, VNO %0d bit %0d: irq never rose", v, b));
        return;
      end
      rise = clock_count;
      x = clock_count + 20;
    end else begin
      x = ref_clock + ev_l[slot] + j - ev_e[slot];
    end
    while (clock_count < x) @(posedge clk);
    x = clock_count;
    apb.lead_clocks = 0;
    apb.transfer(1'b1, addr, data, 4'hf, rdata, error);
    apb.lead_clocks = 1;
    c = apb_access_clock;
    checks++;
    if (error !== 1'b0) fail($sformatf("sweep write %h: PSLVERR", addr));
    if (kind == 0) begin
      while (b_count[v] < b0 + n) @(posedge clk);
      ref_clock = b_clock[v];
    end
    s_pred = ref_clock + ev_l[slot];
    to = (c > ref_clock ? c : ref_clock) + 40;
    if (ev_calibrated[slot] && s_pred + 40 > to) to = s_pred + 40;
    wait_clock(to + 8);
    apb.read(20'h00404 + v * 20'h40, status1);
    if (kind == 0) memory.stall_until[v] = '1;

    // the history holds 4,096 clocks, so the fit starts shortly before the set
    from = t0;
    if (rise >= 0 && rise - 200 > from) from = rise - 200;
    if (rise < 0 && s_pred - 200 > from) from = s_pred - 200;
    checks++;
    if (to - from >= HIST - 16) begin
      fail($sformatf("sweep, VNO %0d bit %0d: %0d clocks to fit, more than the history", v, b, to - from));
      return;
    end
    fits = 0;
    first_fit = -1;
    for (longint s = from; s + 3 <= to; s++) begin
      if (sweep_fits_bit(v, b, cmp, s, c, is_mask, data[2:0], status0[2:0], mask0[2:0], from, to, status1[2:0]))
      begin
        if (fits == 0) first_fit = s;
        fits++;
      end
    end
    checks++;
    if (!ev_calibrated[slot]) begin
      if (fits != 1) begin
        fail($sformatf("sweep calibration, VNO %0d bit %0d: %0d set clocks fit, irq%s, status %h then %h", v, b,
                       fits, irq_edges(v, from, to, c), status0, status1));
        return;
      end
      ev_l[slot] = first_fit - ref_clock;
      ev_r[slot] = ref_clock - t0;
      ev_e[slot] = c - x;
      ev_calibrated[slot] = 1;
      if (kind == 0)
        $display("tb_top: sweep calibration, VNO %0d: status bit %0d set %0d clocks after the last write response",
                 v, b, ev_l[slot]);
      else
        $display("tb_top: sweep calibration, VNO %0d: status bit %0d set %0d clocks after the reference ADC line",
                 v, b, ev_l[slot]);
      return;
    end
    if (!sweep_fits_bit(v, b, cmp, s_pred, c, is_mask, data[2:0], status0[2:0], mask0[2:0], from, to,
                        status1[2:0])) begin
      fail($sformatf({"sweep, VNO %0d bit %0d: %s %h written in clock C = S%s%0d, irq%s, status %h then %h",
                      " (%0d set clocks fit%s)"}, v, b, name, data, c >= s_pred ? "+" : "-",
                     c >= s_pred ? c - s_pred : s_pred - c, irq_edges(v, from, to, c), status0, status1, fits,
                     fits != 0 ? $sformatf(", the first at S%s%0d", first_fit >= s_pred ? "+" : "-",
                                           first_fit >= s_pred ? first_fit - s_pred : s_pred - first_fit) : ""));
      return;
    end
    ev_hit[$sformatf("%0d %0d %0d %0d %0d %0d", kind, b, is_mask, data[b], status0[b], c - s_pred)] = 1;
    $display("%s", $sformatf({"tb_top: sweep VNO %0d bit %0d: %s %h in clock C = S%s%0d (aimed at %0d), bit %0d",
                              " before, status %h after, irq%s"}, v, b, name, data, c >= s_pred ? "+" : "-",
             c >= s_pred ? c - s_pred : s_pred - c, j, status0[b], status1, irq_edges(v, from, to, c)));
  endtask

  // SWEEP OF A STATISTICS READ AROUND THE RELEASE OF A RECORD
  // As SWEEP, on the calibration of an earlier SWEEP of the run: the record's held responses are released
  // and a counter of VNO v is read with its first access clock C at S + j, where S is the clock in which
  // the record sets RECORD, then read again at once and a third time about 50 clocks later. RECORD must be
  // clear before and enabled in the mask, so irq[v] confirms S. Each read must give the count before the
  // record or one more, the reads must not go down, and the third must hold the record. Every read is kept
  // by its clock relative to S for SWEEPRCOVER.
  bit read_hit[longint];  // first reads by clock relative to S
  bit read_old[longint];  // reads that gave the count before the record
  bit read_new[longint];  // reads that gave the count after it

  function automatic string from_ref(input string name, input longint t, input longint ref_clock);
    return $sformatf("%s%s%0d", name, t >= ref_clock ? "+" : "-", t >= ref_clock ? t - ref_clock : ref_clock - t);
  endfunction

  task automatic sweep_read(input int unsigned v, input int unsigned n, input logic [19:0] addr,
                            input logic [31:0] count, input int j);
    logic [31:0] status0;
    logic [31:0] mask0;
    logic [31:0] status1;
    logic [31:0] value[3];
    longint clock[3];
    logic error;
    int unsigned b0;
    longint t0, b_last, s_pred, wait_clocks, to;
    checks++;
    if (!sweep_calibrated) begin
      fail($sformatf("read sweep of %h before any SWEEP calibration", addr));
      return;
    end
    while (memory.pending(v) < n || !memory.all_due(v)) @(posedge clk);
    apb.read(20'h00404 + v * 20'h40, status0);
    apb.read(20'h00408 + v * 20'h40, mask0);
    checks++;
    if (status0[0] !== 1'b0 || mask0[0] !== 1'b1) begin
      fail($sformatf("read sweep, VNO %0d: status %h, mask %h, RECORD must be clear and enabled", v, status0, mask0));
      return;
    end
    @(posedge clk);
    b0 = b_count[v];
    t0 = clock_count + 1;
    memory.stall_until[v] = memory.clock_count + SWEEP_LEAD;
    wait_clocks = sweep_r + sweep_l + j - sweep_e;
    if (wait_clocks < 0) wait_clocks = 0;
    repeat (wait_clocks) @(posedge clk);
    // the second read keeps the idle clock that the bus model needs between accesses
    for (int k = 0; k < 2; k++) begin
      apb.lead_clocks = k;
      apb.transfer(1'b0, addr, '0, '0, value[k], error);
      clock[k] = apb_access_clock;
      checks++;
      if (error !== 1'b0) fail($sformatf("read sweep %h: PSLVERR", addr));
    end
    apb.lead_clocks = 1;
    while (b_count[v] < b0 + n) @(posedge clk);
    b_last = b_clock[v];
    to = ((clock[1] > b_last) ? clock[1] : b_last) + 40;
    wait_clock(to + 8);
    apb.read(20'h00404 + v * 20'h40, status1);
    apb.read(addr, value[2]);
    clock[2] = apb_access_clock;
    memory.stall_until[v] = '1;

    s_pred = b_last + sweep_l;
    checks++;
    if (!sweep_fits(v, s_pred, clock[0], 1'b0, 3'b000, status0[2:0], mask0[2:0], t0, to, status1[2:0])) begin
      fail($sformatf("read sweep, VNO %0d: RECORD not set in the calibrated clock, irq%s, status %h then %h", v,
                     irq_edges(v, t0, to, clock[0]), status0, status1));
      return;
    end
    for (int k = 0; k < 3; k++) begin
      checks++;
      if (value[k] !== count && value[k] !== count + 1) begin
        fail($sformatf("read %0d of %h in clock %s = %0d, expected %0d or %0d", k, addr,
                       from_ref("S", clock[k], s_pred), value[k], count, count + 1));
        return;
      end
    end
    checks++;
    if (value[1] < value[0] || value[2] < value[1])
      fail($sformatf("reads of %h in clocks %s, %s and %s went back: %0d, %0d, %0d", addr,
                     from_ref("S", clock[0], s_pred), from_ref("S", clock[1], s_pred), from_ref("S", clock[2], s_pred),
                     value[0], value[1], value[2]));
    checks++;
    if (value[2] !== count + 1)
      fail($sformatf("read of %h in clock %s = %0d misses the record", addr, from_ref("S", clock[2], s_pred),
                     value[2]));
    read_hit[clock[0]-s_pred] = 1;
    for (int k = 0; k < 2; k++) begin
      if (value[k] === count) read_old[clock[k]-s_pred] = 1;
      else read_new[clock[k]-s_pred] = 1;
    end
    $display("tb_top: read sweep VNO %0d: %h in clocks %s and %s (aimed at %0d) = %0d and %0d, before %0d", v, addr,
             from_ref("S", clock[0], s_pred), from_ref("S", clock[1], s_pred), j, value[0], value[1], count);
  endtask

  // Every clock from S + lo to S + hi reached by a first read, the count before the record in every read
  // up to S + old_to, after it from S + new_from, and one clock from which every read holds the record.
  task automatic sweep_read_cover(input int lo, input int hi, input int old_to, input int new_from);
    longint last_old = -1000;
    longint first_new = 1000;
    for (int k = lo; k <= hi; k++) begin
      checks++;
      if (!read_hit.exists(k)) fail($sformatf("no statistics read reached clock %s", from_ref("S", k, 0)));
    end
    foreach (read_old[k]) if (k > last_old) last_old = k;
    foreach (read_new[k]) if (k < first_new) first_new = k;
    checks++;
    if (last_old >= first_new)
      fail($sformatf("a read in clock %s gave the count before the record, one in %s the count after",
                     from_ref("S", last_old, 0), from_ref("S", first_new, 0)));
    checks++;
    if (first_new <= old_to) fail($sformatf("a read in clock %s holds the record", from_ref("S", first_new, 0)));
    checks++;
    if (last_old >= new_from) fail($sformatf("a read in clock %s misses the record", from_ref("S", last_old, 0)));
    $display("tb_top: read sweep: the count before the record up to clock %s, after it from %s",
             from_ref("S", last_old, 0), from_ref("S", first_new, 0));
  endtask

  // AXI_STOP AT THE FIRST AWVALID OF A BURST
  // A write of data to addr (a RING_CONS write that gives a waiting record its ring entry) is placed in
  // clock W, and CTRL.AXI_STOP is written with its first access clock C at A + j, where A is the clock in
  // which the record's burst first asserts AWVALID. The first op of a run calibrates A - W and writes no
  // stop. The VNO's responses are held until its burst has every beat, so STATUS.AXI_IDLE reads 0 then,
  // and must read 1 within STOP_IDLE_CLOCKS of the response. No other burst may start from W to 300 clocks
  // after C. A burst that does not start at all is accepted only for C before the calibrated A.
  localparam int STOP_WAIT = 300;
  localparam int STOP_IDLE_CLOCKS = 64;
  bit stop_calibrated = 0;
  longint stop_d;  // A less W
  longint stop_e;  // first access clock less the clock in which the transfer starts
  bit stop_hit[longint];  // stops by C less A, or -1000 for a burst held
  longint unsigned aw_starts = 0;  // bursts that asserted AWVALID
  longint unsigned aw_first_clock = 0;  // clock of the latest first AWVALID
  logic [2:0] aw_first_id;
  logic [7:0] aw_first_len;
  logic [31:0] aw_first_addr;
  longint unsigned w_beats = 0;
  longint unsigned w_lasts = 0;
  bit aw_offered = 1'b0;  // AWVALID high and not yet taken

  always @(posedge clk) begin
    if (m_axi_awvalid && !aw_offered) begin
      aw_starts <= aw_starts + 1;
      aw_first_clock <= clock_count;
      aw_first_id <= m_axi_awid;
      aw_first_len <= m_axi_awlen;
      aw_first_addr <= m_axi_awaddr;
    end
    aw_offered <= m_axi_awvalid && !m_axi_awready;
    if (m_axi_wvalid && m_axi_wready) begin
      w_beats <= w_beats + 1;
      if (m_axi_wlast) w_lasts <= w_lasts + 1;
    end
  end

  task automatic stop_at_aw(input int unsigned v, input logic [19:0] addr, input logic [31:0] data, input int j);
    logic [31:0] rdata;
    logic [31:0] status;
    logic error;
    longint unsigned starts0, beats0, lasts0;
    int unsigned b0;
    longint x, w, c, a, target;
    memory.stall_until[v] = '1;
    starts0 = aw_starts;
    beats0 = w_beats;
    lasts0 = w_lasts;
    b0 = b_count[v];
    @(posedge clk);
    x = clock_count;
    apb.lead_clocks = 0;
    apb.transfer(1'b1, addr, data, 4'hf, rdata, error);
    w = apb_access_clock;
    checks++;
    if (error !== 1'b0) fail($sformatf("write %h: PSLVERR", addr));
    c = -1;
    if (!stop_calibrated) begin
      while (aw_starts == starts0 && clock_count < w + 2000) @(posedge clk);
      checks++;
      if (aw_starts == starts0) begin
        fail($sformatf("stop calibration, VNO %0d: no burst within 2000 clocks of the write", v));
        apb.lead_clocks = 1;
        return;
      end
      @(posedge clk);
      stop_d = aw_first_clock - w;
      stop_e = w - x;
      stop_calibrated = 1;
      $display("tb_top: stop calibration, VNO %0d: first AWVALID %0d clocks after the write", v, stop_d);
    end else begin
      target = w + stop_d + j - stop_e;
      checks++;
      if (target <= longint'(clock_count))
        fail($sformatf("AXI_STOP aimed at %s, too soon after the write", from_ref("A", j, 0)));
      do @(posedge clk); while (clock_count < target);
      apb.transfer(1'b1, 20'h00004, 32'h1, 4'hf, rdata, error);
      c = apb_access_clock;
      checks++;
      if (error !== 1'b0) fail("AXI_STOP write: PSLVERR");
    end
    apb.lead_clocks = 1;
    wait_clock((c > w ? c : w) + STOP_WAIT);

    checks++;
    if (aw_starts - starts0 > 1) begin
      fail($sformatf("VNO %0d: %0d bursts from the write to %0d clocks after the later write", v,
                     aw_starts - starts0, STOP_WAIT));
      memory.stall_until[v] = 0;
      return;
    end
    if (aw_starts == starts0) begin
      checks++;
      if (c < 0 || c >= w + stop_d)
        fail($sformatf("VNO %0d: no burst with AXI_STOP in clock W+%0d, the burst was due in W+%0d", v, c - w,
                       stop_d));
      apb.read(20'h00008, status);
      checks++;
      if (status[0] !== 1'b1) fail($sformatf("STATUS %h with the burst held by AXI_STOP", status));
      stop_hit[-1000] = 1;
      $display("tb_top: AXI_STOP in clock W+%0d, aimed at %s: the burst is held", c - w, from_ref("A", j, 0));
      memory.stall_until[v] = 0;
      return;
    end

    a = aw_first_clock;
    checks++;
    if (aw_first_id != v[2:0] || w_beats - beats0 != aw_first_len + 1 || w_lasts - lasts0 != 1)
      fail($sformatf("burst of VNO %0d, %0d beats, %0d WLAST %s, expected VNO %0d, %0d beats", aw_first_id,
                     w_beats - beats0, w_lasts - lasts0,
                     c < 0 ? "without AXI_STOP" : {"with AXI_STOP in ", from_ref("A", c, a)}, v, aw_first_len + 1));
    apb.read(20'h00008, status);
    checks++;
    if (status[0] !== 1'b0) fail($sformatf("STATUS %h while a response is held", status));
    memory.stall_until[v] = 0;
    while (b_count[v] == b0) @(posedge clk);
    do apb.read(20'h00008, status);
    while (status[0] !== 1'b1 && apb_access_clock < b_clock[v] + STOP_IDLE_CLOCKS);
    checks++;
    if (status[0] !== 1'b1) fail($sformatf("AXI_IDLE still clear %0d clocks after the response", STOP_IDLE_CLOCKS));
    if (c >= 0) begin
      stop_hit[c-a] = 1;
      $display("tb_top: AXI_STOP in clock %s (aimed at %s), burst %h of %0d beats", from_ref("A", c, a),
               from_ref("A", j, 0), aw_first_addr, aw_first_len + 1);
    end
  endtask

  // Every C - A from lo to hi reached by an AXI_STOP whose burst started
  task automatic stop_cover(input int lo, input int hi);
    for (int k = lo; k <= hi; k++) begin
      checks++;
      if (!stop_hit.exists(k)) fail($sformatf("no AXI_STOP reached clock %s", from_ref("A", k, 0)));
    end
  endtask

  // CONFIGURATION SCRIPT
  task automatic run_script();
    int fd;
    int operations = 0;
    int number = 0;
    int parsed;
    string line;
    string op;
    int unsigned a, d, m;
    logic [31:0] rdata;
    logic error;
    fd = $fopen({vectors, "/apb.txt"}, "r");
    if (fd == 0) begin
      fail("no apb.txt");
      return;
    end
    while ($fgets(line, fd)) begin
      number++;
      if ($sscanf(line, "%s", op) != 1) continue;
      operations++;
      case (op)
        "W", "WE": begin
          if (!line_fields("apb.txt", number, line, $sscanf(line, "%s %h %h", op, a, d), "%s %h %h")) continue;
          apb.write(a[19:0], d, op == "WE", error);
          if (error === 1'b0) follow_ring(a[19:0], d);
        end
        "R": begin
          parsed = $sscanf(line, "%s %h %h %h", op, a, d, m);
          if (!line_fields("apb.txt", number, line, parsed, "%s %h %h %h")) continue;
          apb.read(a[19:0], rdata);
          checks++;
          if ((rdata & m) !== (d & m)) fail($sformatf("APB read %h = %h, expected %h under %h", a, rdata, d, m));
        end
        "RSUM": begin
          // two registers read one after the other, checked by their sum
          int unsigned b;
          logic [31:0] second;
          parsed = $sscanf(line, "%s %h %h %h", op, a, b, d);
          if (!line_fields("apb.txt", number, line, parsed, "%s %h %h %h")) continue;
          apb.read(a[19:0], rdata);
          apb.read(b[19:0], second);
          checks++;
          if (rdata + second !== d)
            fail($sformatf("APB reads %h = %0d and %h = %0d, expected %0d together", a, rdata, b, second, d));
        end
        "T": begin
          if (!line_fields("apb.txt", number, line, $sscanf(line, "%s %h", op, a), "%s %h")) continue;
          last_t_line = a;
          while (adc.line < a && !adc.done) begin
            @(posedge clk);
            // pages held, polled while waiting when the run is checked after simulation
            if (software_log != 0 && clock_count % 32 == 0) begin
              apb.read(20'h00428 + poll_vno * 20'h40, rdata);
              poll_vno = (poll_vno + 1) % NVNO;
            end
          end
        end
        "WS": begin
          // write with its first access clock j clocks from the clock of the strobe on ADC line l
          int unsigned l, e;
          int j;
          parsed = $sscanf(line, "%s %h %h %h %d %h", op, l, a, d, j, e);
          if (!line_fields("apb.txt", number, line, parsed, "%s %h %h %h %d %h")) continue;
          write_at_strobe(l, a[19:0], d, j, e[0]);
        end
        "WP": begin
          // a register written low at P + j of the strobe on ADC line l and high n clocks later
          int unsigned l, h;
          int j, n;
          parsed = $sscanf(line, "%s %h %h %h %h %d %d", op, l, a, d, h, j, n);
          if (!line_fields("apb.txt", number, line, parsed, "%s %h %h %h %h %d %d")) continue;
          pulse_at_strobe(l, a[19:0], d, h, j, n);
        end
        "WX": begin
          if (!line_fields("apb.txt", number, line, $sscanf(line, "%s %h %h", op, a, d), "%s %h %h")) continue;
          apb.transfer(1'b1, a[19:0], d, 4'hf, rdata, error);
        end
        "CONSUME": begin
          if (!line_fields("apb.txt", number, line, $sscanf(line, "%s %h", op, a), "%s %h")) continue;
          apb.read(20'h00420 + a * 20'h40, rdata);
          apb.write(20'h00424 + a * 20'h40, {16'h0, rdata[15:0]}, 1'b0, error);
        end
        "RST": begin
          if (!line_fields("apb.txt", number, line, $sscanf(line, "%s %h", op, a), "%s %h")) continue;
          rst_n <= 1'b0;
          repeat (a) @(posedge clk);
          memory.clear();
          rst_n <= 1'b1;
          read_id();
        end
        "RSTW", "RSTR": begin
          // reset, then one access with its access phase in clock at after the reset
          int unsigned clocks, at;
          if (op == "RSTW") begin
            parsed = $sscanf(line, "%s %h %h %h %h", op, clocks, at, a, d);
            if (!line_fields("apb.txt", number, line, parsed, "%s %h %h %h %h")) continue;
            m = '1;
          end else begin
            parsed = $sscanf(line, "%s %h %h %h %h %h", op, clocks, at, a, d, m);
            if (!line_fields("apb.txt", number, line, parsed, "%s %h %h %h %h %h")) continue;
          end
          rst_n <= 1'b0;
          repeat (clocks) @(posedge clk);
          memory.clear();
          rst_n <= 1'b1;
          reset_access(op == "RSTW", at, a[19:0], d, m);
        end
        "READY": begin
          if (!line_fields("apb.txt", number, line, $sscanf(line, "%s %h", op, a), "%s %h")) continue;
          memory.ready_pct = a;
        end
        "STALL": begin
          if (!line_fields("apb.txt", number, line, $sscanf(line, "%s %h %h", op, a, d), "%s %h %h")) continue;
          memory.stall_until[a] = memory.clock_count + d;
        end
        "BERR": begin
          if (!line_fields("apb.txt", number, line, $sscanf(line, "%s %h %h", op, a, d), "%s %h %h")) continue;
          memory.error_next[a] = d;
        end
        "HOLD": begin
          // responses of an ID held until an op releases them
          if (!line_fields("apb.txt", number, line, $sscanf(line, "%s %h", op, a), "%s %h")) continue;
          memory.stall_until[a] = '1;
        end
        "WAIT": begin
          if (!line_fields("apb.txt", number, line, $sscanf(line, "%s %h", op, a), "%s %h")) continue;
          repeat (a) @(posedge clk);
        end
        "P": begin
          parsed = $sscanf(line, "%s %h %h %h", op, a, d, m);
          if (!line_fields("apb.txt", number, line, parsed, "%s %h %h %h")) continue;
          poll(a[19:0], d, m);
        end
        "IRQALLOW": begin
          if (!line_fields("apb.txt", number, line, $sscanf(line, "%s %h", op, a), "%s %h")) continue;
          irq_allowed  = a[7:0];
          irq_reported = '0;
        end
        "IRQ": begin
          if (!line_fields("apb.txt", number, line, $sscanf(line, "%s %h %h", op, d, m), "%s %h %h")) continue;
          checks++;
          if ((irq & m[7:0]) !== (d[7:0] & m[7:0]))
            fail($sformatf("irq %h, expected %h under %h", irq, d[7:0], m[7:0]));
        end
        "WI": begin
          int unsigned irq_before, irq_after;
          parsed = $sscanf(line, "%s %h %h %h %h", op, a, d, irq_before, irq_after);
          if (!line_fields("apb.txt", number, line, parsed, "%s %h %h %h %h")) continue;
          write_irq(a[19:0], d, irq_before[7:0], irq_after[7:0]);
        end
        "SWEEP": begin
          int unsigned n;
          int j;
          parsed = $sscanf(line, "%s %h %h %h %h %d", op, a, n, m, d, j);
          if (!line_fields("apb.txt", number, line, parsed, "%s %h %h %h %h %d")) continue;
          sweep(a, n, m[19:0], d, j);
        end
        "SWEEPCOVER": begin
          // every clock from S + lo to S + hi reached by a write of this register and value with RECORD as given
          int unsigned kind, value, init;
          int lo, hi;
          string name;
          parsed = $sscanf(line, "%s %h %h %h %d %d", op, kind, value, init, lo, hi);
          if (!line_fields("apb.txt", number, line, parsed, "%s %h %h %h %d %d")) continue;
          if (kind != 0) name = "VNO_IRQ_MASK";
          else name = "VNO_STATUS";
          for (int k = lo; k <= hi; k++) begin
            checks++;
            if (!sweep_hit.exists($sformatf("%0d %0d %0d %0d", kind, value, init, k)))
              fail($sformatf("no %s write of %0d with RECORD %0d reached clock S%s%0d", name, value, init,
                             k < 0 ? "-" : "+", k < 0 ? -k : k));
          end
        end
        "IRQFIX": begin
          // from now on the lines under m must stay at d in every clock
          if (!line_fields("apb.txt", number, line, $sscanf(line, "%s %h %h", op, m, d), "%s %h %h")) continue;
          irq_fix_mask = m[7:0];
          irq_fix_value = d[7:0];
          irq_fix_reported = 1'b0;
        end
        "SWEEPE": begin
          int unsigned kind, v, n, b, cmp;
          int j;
          parsed = $sscanf(line, "%s %h %h %h %h %h %h %h %d", op, kind, v, n, b, cmp, a, d, j);
          if (!line_fields("apb.txt", number, line, parsed, "%s %h %h %h %h %h %h %h %d")) continue;
          sweep_event(kind, v, n, b, cmp[2:0], a[19:0], d, j);
        end
        "SWEEPECOVER": begin
          // every clock from S + lo to S + hi reached by a write of value with the bit as init before the set
          int unsigned kind, b, is_mask, value, init;
          int lo, hi;
          string name;
          parsed = $sscanf(line, "%s %h %h %h %h %h %d %d", op, kind, b, is_mask, value, init, lo, hi);
          if (!line_fields("apb.txt", number, line, parsed, "%s %h %h %h %h %h %d %d")) continue;
          if (is_mask != 0) name = "VNO_IRQ_MASK";
          else name = "VNO_STATUS";
          for (int k = lo; k <= hi; k++) begin
            checks++;
            if (!ev_hit.exists($sformatf("%0d %0d %0d %0d %0d %0d", kind, b, is_mask, value, init, k)))
              fail($sformatf("no %s write of bit %0d = %0d with the bit %0d before reached clock S%s%0d", name, b,
                             value, init, k < 0 ? "-" : "+", k < 0 ? -k : k));
          end
        end
        "SWEEPR": begin
          int unsigned v, n;
          int j;
          parsed = $sscanf(line, "%s %h %h %h %h %d", op, v, n, a, d, j);
          if (!line_fields("apb.txt", number, line, parsed, "%s %h %h %h %h %d")) continue;
          sweep_read(v, n, a[19:0], d, j);
        end
        "SWEEPRCOVER": begin
          int lo, hi, old_to, new_from;
          parsed = $sscanf(line, "%s %d %d %d %d", op, lo, hi, old_to, new_from);
          if (!line_fields("apb.txt", number, line, parsed, "%s %d %d %d %d")) continue;
          sweep_read_cover(lo, hi, old_to, new_from);
        end
        "STOPAW": begin
          int unsigned v;
          int j;
          parsed = $sscanf(line, "%s %h %h %h %d", op, v, a, d, j);
          if (!line_fields("apb.txt", number, line, parsed, "%s %h %h %h %d")) continue;
          stop_at_aw(v, a[19:0], d, j);
        end
        "STOPCOVER": begin
          int lo, hi;
          parsed = $sscanf(line, "%s %d %d", op, lo, hi);
          if (!line_fields("apb.txt", number, line, parsed, "%s %d %d")) continue;
          stop_cover(lo, hi);
        end
        "AWQUIET": begin
          // no burst may assert AWVALID for the next a clocks
          longint unsigned starts0;
          if (!line_fields("apb.txt", number, line, $sscanf(line, "%s %h", op, a), "%s %h")) continue;
          starts0 = aw_starts;
          repeat (a) @(posedge clk);
          checks++;
          if (aw_starts != starts0)
            fail($sformatf("%0d bursts in %0d clocks that must be quiet", aw_starts - starts0, a));
        end
        default: fail($sformatf("apb.txt line %0d: unknown operation %s", number, op));
      endcase
    end
    $fclose(fd);
    if (operations == 0) fail("apb.txt holds no operation");
  endtask

  // RINGS
  // A VNO may move its ring while drained, so each ring is listed with the first record it takes.
  localparam int NRING = 4;
  int unsigned ring_count[NVNO];
  int unsigned ring_first[NVNO][NRING];
  int unsigned ring_base[NVNO][NRING];
  int unsigned ring_entries[NVNO][NRING];
  int unsigned ring_stride[NVNO][NRING];
  int unsigned expected_count[NVNO];
  bit          unchecked[NVNO];  // VNOs whose records the model does not predict

  task automatic load_rings();
    int fd;
    int fields;
    int number = 0;
    string line;
    int unsigned v, base, log2n, stride, first, k;
    fd = $fopen({vectors, "/ring.txt"}, "r");
    if (fd == 0) begin
      fail("no ring.txt");
      return;
    end
    while ($fgets(line, fd)) begin
      string word;
      number++;
      // a blank line holds no ring; any other line gives VNO, base, size, stride and the first record,
      // which may be left out for a ring taken from the start
      if ($sscanf(line, "%s", word) != 1) continue;
      first  = 0;
      fields = $sscanf(line, "%h %h %h %h %h", v, base, log2n, stride, first);
      if (!line_fields("ring.txt", number, line, fields, count_fields(line) == 4 ? "%h %h %h %h" : "%h %h %h %h %h"))
        continue;
      if (v >= NVNO) begin
        fail($sformatf("ring.txt line %0d: VNO %0d of %0d: %s", number, v, NVNO, chomp(line)));
        continue;
      end
      k = ring_count[v];
      if (k == NRING) begin
        fail($sformatf("VNO %0d has more than %0d rings", v, NRING));
        continue;
      end
      ring_count[v]      = k + 1;
      ring_first[v][k]   = first;
      ring_base[v][k]    = base;
      ring_entries[v][k] = 1 << log2n;
      ring_stride[v][k]  = stride * 64;
      if (k == 0) begin
        memory.ring_base[v]  = base;
        memory.ring_bytes[v] = ring_entries[v][k] * ring_stride[v][k];
        memory.ring_known[v] = 1;
      end
    end
    $fclose(fd);
    begin
      int unsigned rings = 0;
      for (int v = 0; v < NVNO; v++) rings += ring_count[v];
      if (rings == 0) fail("ring.txt lists no ring");
    end
  endtask

  function automatic longint unsigned ring_address(input int unsigned v, input int unsigned seq);
    int unsigned k = 0;
    for (int r = 1; r < ring_count[v]; r++) begin
      if (ring_first[v][r] <= seq) k = r;
    end
    return ring_base[v][k] + (seq % ring_entries[v][k]) * ring_stride[v][k];
  endfunction

  // string atohex() stops at 32 bits, so 64-bit words go through sscanf
  function automatic logic [63:0] hex64(string text);
    logic [63:0] value;
    if ($sscanf(text, "%h", value) != 1) value = 'x;
    return value;
  endfunction

  // Empty for a good line of records.txt or candidates.txt: the mask, or VNO, sequence number and at least
  // the eight metadata words, every field after MASK in hex.
  function automatic string record_problem(input string tokens[$]);
    string problem;
    if (tokens[0] == "MASK") begin
      if (tokens.size() != 9) return $sformatf("MASK line with %0d of 8 words", tokens.size() - 1);
      return dbd_vector_pkg::hex_fields_problem(tokens, 1);
    end
    if (tokens.size() < 10) return $sformatf("record line with %0d fields", tokens.size());
    problem = dbd_vector_pkg::hex_fields_problem(tokens, 0);
    if (problem != "") return problem;
    if (tokens[0].atohex() >= NVNO) return $sformatf("VNO %s of %0d", tokens[0], NVNO);
    return "";
  endfunction

  longint unsigned ring_iterations[NVNO];  // iteration fields of the records read back
  int unsigned ring_records[NVNO];
  real esno_sum = 0.0;  // Es/N0 fields of the records read back, in dB
  real esno_square = 0.0;
  int unsigned esno_count = 0;

  // RECORD SCOREBOARD
  // Records are compared after the run, at their ring positions, so order across VNOs is free.
  task automatic check_records(input bit count_only);
    int fd;
    int code;
    int number = 0;
    string line;
    logic [63:0] mask[8];
    int unsigned records = 0;
    for (int w = 0; w < 8; w++) mask[w] = '1;
    fd = $fopen({vectors, "/records.txt"}, "r");
    if (fd == 0) begin
      fail("no records.txt");
      return;
    end
    while ($fgets(line, fd)) begin
      string tokens  [$];
      string problem;
      number++;
      dbd_vector_pkg::split(line, tokens);
      if (tokens.size() == 0) continue;
      // the file is read twice, so a bad line is reported on the counting pass only
      problem = record_problem(tokens);
      if (problem != "") begin
        if (count_only) fail($sformatf("records.txt line %0d: %s", number, problem));
        continue;
      end
      if (tokens[0] == "MASK") begin
        for (int w = 0; w < 8; w++) mask[w] = hex64(tokens[w+1]);
      end else begin
        int unsigned v, seq;
        int version;
        int unsigned start_clock;
        longint unsigned addr;
        v   = tokens[0].atohex();
        seq = tokens[1].atohex();
        records++;
        if (count_only) begin
          expected_count[v]++;
          continue;
        end
        addr = ring_address(v, seq);

        // A ring position holds every record written there, so take the one whose first word
        // names this record, and for every word the first value written from then on. A record
        // lost to a bus error, or an older pass over the ring, may have used the same position.
        version = -1;
        for (int k = 0; k < memory.versions(addr); k++) begin
          if ((memory.read_version(addr, k) & mask[0]) === (hex64(tokens[2]) & mask[0])) version = k;
        end
        if (version < 0 && memory.versions(addr) > 0) version = memory.versions(addr) - 1;
        checks++;
        if (version < 0) begin
          fail($sformatf("VNO %0d record %0d never written", v, seq));
          continue;
        end
        start_clock = memory.version_clock(addr, version);
        for (int w = 0; w + 2 < tokens.size(); w++) begin
          logic [63:0] expected;
          logic [63:0] seen;
          logic [63:0] word_mask;
          int word_version;
          expected     = hex64(tokens[w+2]);
          word_mask    = (w < 8) ? mask[w] : '1;
          word_version = memory.first_version_from(addr + 8 * w, start_clock);
          checks++;
          if (word_version < 0) begin
            fail($sformatf("VNO %0d record %0d word %0d never written", v, seq, w));
            break;
          end
          seen = memory.read_version(addr + 8 * w, word_version);
          if (w == 1) begin
            esno_sum += $signed(seen[63:48]) / 256.0;
            esno_square += ($signed(seen[63:48]) / 256.0) ** 2;
            esno_count++;
          end
          if (w == 3) begin
            ring_iterations[v] += seen[5:0];
            ring_records[v]++;
            // buffer port waits only add to the decoder clocks that the mask leaves out
            checks++;
            if (seen[27:8] < expected[27:8])
              fail($sformatf("VNO %0d record %0d: %0d decoder clocks, fewer than the %0d without waits", v, seq,
                             seen[27:8], expected[27:8]));
          end
          if ((seen & word_mask) !== (expected & word_mask)) begin
            fail($sformatf("VNO %0d record %0d word %0d: %h, expected %h", v, seq, w, seen, expected));
          end
        end
      end
    end
    $fclose(fd);
    $display("tb_top: %0d expected records", records);
    // Every scenario predicts records, except in checking mode, where the model leaves records.txt empty
    // and the check after the run matches every record of the port log to its burst.
    if (records == 0 && software_log == 0) fail("records.txt predicts no record, so none is compared");
  endtask

  // STATISTICS AND PRODUCER INDICES
  task automatic check_stats();
    int fd;
    int unsigned v, k, value;
    logic [31:0] rdata;
    fd = $fopen({vectors, "/stats.txt"}, "r");
    if (fd == 0) begin
      fail("no stats.txt");
      return;
    end
    begin
      string line;
      string word;
      int lines = 0;
      int number = 0;
      // one counter a line, read line by line so that a short line cannot borrow the fields of the next
      while ($fgets(line, fd)) begin
        number++;
        if ($sscanf(line, "%s", word) != 1) continue;
        if (!line_fields("stats.txt", number, line, $sscanf(line, "%h %h %h", v, k, value), "%h %h %h")) continue;
        if (v >= NVNO || k >= 16) begin
          fail($sformatf("stats.txt line %0d: no counter %0d of VNO %0d: %s", number, k, v, chomp(line)));
          continue;
        end
        lines++;
        apb.read(20'h00800 + v * 20'h40 + k * 4, rdata);
        checks++;
        if (rdata !== value) fail($sformatf("VNO %0d counter %0d = %0d, expected %0d", v, k, rdata, value));
      end
      // the model lists the counters of every VNO it predicts, which is every VNO outside checking mode
      if (lines == 0 && software_log == 0) fail("stats.txt lists no counter, so none is compared");
    end
    $fclose(fd);
  endtask

  // Waits until every VNO has its expected records and holds no page, or fails after DRAIN_CLOCKS.
  task automatic wait_drained(output bit drained);
    logic [31:0] rdata;
    bit done;
    longint unsigned start = clock_count;
    do begin
      done = 1;
      for (int v = 0; v < NVNO; v++) begin
        apb.read(20'h00420 + v * 20'h40, rdata);
        if (!unchecked[v] && rdata[15:0] != expected_count[v][15:0]) done = 0;
        apb.read(20'h00404 + v * 20'h40, rdata);
        if (!rdata[9]) done = 0;
      end
      if (!done) repeat (64) @(posedge clk);
    end while (!done && clock_count - start < DRAIN_CLOCKS / 2);
    drained = done;
    if (!done) begin
      for (int v = 0; v < NVNO; v++) begin
        apb.read(20'h00420 + v * 20'h40, rdata);
        if (!unchecked[v] && rdata[15:0] != expected_count[v][15:0])
          fail($sformatf("VNO %0d producer index %0d, expected %0d records", v, rdata[15:0], expected_count[v]));
        // a VNO that still holds pages when the wait runs out has a burst stuck in the block
        apb.read(20'h00404 + v * 20'h40, rdata);
        if (!rdata[9]) fail($sformatf("VNO %0d not drained %0d clocks after the stimulus", v, DRAIN_CLOCKS / 2));
      end
    end
  endtask

  // EXACTLY-ONCE ACCOUNTING
  // Every window btp issues is either refused on arrival or opened, and every window ends once,
  // as a record or as one drop. Bursts may still be in flight only when the run did not drain.
  task automatic check_accounting(input bit drained);
    logic [31:0] counter[12];
    for (int v = 0; v < NVNO; v++) begin
      longint unsigned ends = 0;
      int unsigned issued;
      int unsigned refused;
      issued  = dut.top_checker.windows_issued[v];
      refused = dut.top_checker.windows_refused[v];
      for (int k = 0; k < 12; k++) apb.read(20'h00800 + v * 20'h40 + k * 4, counter[k]);
      for (int k = 2; k < 12; k++) ends += counter[k];
      checks++;
      if (counter[0] + refused != issued)
        fail($sformatf("VNO %0d: %0d windows issued, %0d opened and %0d refused", v, issued, counter[0], refused));
      checks++;
      if (drained && ends != issued)
        fail($sformatf("VNO %0d: %0d windows issued, %0d ended (drained)", v, issued, ends));
      else if (ends > issued)
        fail($sformatf("VNO %0d: %0d windows issued, %0d ended", v, issued, ends));
      else if (ends != issued)
        $display("tb_top: VNO %0d has %0d bursts in flight at the end", v, issued - ends);
      checks++;
      if (counter[1] > counter[0])
        fail($sformatf("VNO %0d: %0d detections from %0d windows", v, counter[1], counter[0]));
    end
  endtask

  // TARGET MEASUREMENT
  // Decoder service per VNO from the dispatch and completion buses that the bus monitor logs, with each
  // descriptor's VNO taken from the admission that granted it. A VNO is backlogged from the demap end of
  // a codeword until its decode completes.
  string target_kind = "";
  int target_vno[2];
  int unsigned target_window;
  int unsigned target_step;
  int unsigned target_tolerance;
  int unsigned target_cap;
  int unsigned target_windows;  // disjoint windows with both VNOs backlogged, at least
  int target_esno;  // 1/100 dB
  int unsigned target_bursts;
  longint unsigned target_first;
  longint unsigned target_last;
  bit measuring = 0;
  int desc_vno[128];
  int adm_vno = -1;
  int decode_vno = -1;
  longint unsigned decode_start;
  int unsigned in_system[NVNO];
  longint unsigned busy_clocks = 0;
  longint unsigned service_vno[$];
  longint unsigned service_start[$];
  longint unsigned service_end[$];
  bit both_backlogged[$];

  task automatic load_target();
    int fd;
    int lines = 0;
    int number = 0;
    int parsed;
    string line;
    string kind;
    fd = $fopen({vectors, "/target.txt"}, "r");
    if (fd == 0) return;
    while ($fgets(line, fd)) begin
      number++;
      if ($sscanf(line, "%s", kind) != 1) continue;
      lines++;
      if (lines > 1) begin
        fail($sformatf("target.txt line %0d: more than one target: %s", number, chomp(line)));
        continue;
      end
      if (kind == "throughput" || kind == "esno") begin
        parsed = $sscanf(line, "%s %d %d %d %d", kind, target_bursts, target_first, target_last, target_esno);
        if (!line_fields("target.txt", number, line, parsed, "%s %d %d %d %d")) continue;
      end else if (kind == "isolation") begin
        parsed = $sscanf(line, "%s %d %d %d %d %d %d %d %d %d %d", kind, target_bursts, target_first, target_last,
                         target_vno[0], target_vno[1], target_window, target_step, target_tolerance, target_cap,
                         target_windows);
        if (!line_fields("target.txt", number, line, parsed, "%s %d %d %d %d %d %d %d %d %d %d")) continue;
        // the aggressor's admissions hang on decoder timing, so its records are matched, not counted
        unchecked[target_vno[0]] = 1;
      end else begin
        fail($sformatf("target.txt line %0d: unknown target %s", number, kind));
        continue;
      end
      target_kind = kind;
      if (target_last <= target_first) fail("target.txt: measurement span is empty");
    end
    $fclose(fd);
    if (lines == 0) fail("target.txt holds no target");
    for (int d = 0; d < 128; d++) desc_vno[d] = -1;
    for (int v = 0; v < NVNO; v++) in_system[v] = 0;
    measuring = target_kind != "";
  endtask

  always @(posedge clk) begin
    if (measuring && rst_n) begin
      if (dut.bus_monitor.sch_adm_valid && dut.bus_monitor.sch_adm_grant)
        desc_vno[dut.bus_monitor.sch_adm_desc] = adm_vno;
      if (dut.bus_monitor.hdr_adm_valid && dut.bus_monitor.sch_adm_ready)
        adm_vno = dut.bus_monitor.hdr_adm_vno;
      if (dut.bus_monitor.dmp_end_valid && dut.bus_monitor.dmp_end_code == 2'd0) begin
        if (desc_vno[dut.bus_monitor.dmp_end_desc] < 0) fail("demap end of a descriptor never granted");
        else in_system[desc_vno[dut.bus_monitor.dmp_end_desc]]++;
      end
      if (dut.bus_monitor.sch_dec_valid && dut.bus_monitor.ldpc_dec_ready) begin
        decode_vno   = desc_vno[dut.bus_monitor.sch_dec_desc];
        decode_start = clock_count;
      end
      if (dut.bus_monitor.ldpc_done_valid && (decode_vno < 0 || in_system[decode_vno] == 0))
        fail("decode completion without a dispatched codeword of a known VNO");
      else if (dut.bus_monitor.ldpc_done_valid) begin
        service_vno.push_back(decode_vno);
        service_start.push_back(decode_start);
        service_end.push_back(clock_count);
        if (clock_count > target_first && decode_start < target_last)
          busy_clocks += ((clock_count < target_last) ? clock_count : target_last) -
              ((decode_start > target_first) ? decode_start : target_first);
        in_system[decode_vno]--;
        decode_vno = -1;
      end
      if (target_kind == "isolation" && clock_count >= target_first)
        both_backlogged.push_back(in_system[target_vno[0]] != 0 && in_system[target_vno[1]] != 0);
    end
  end

  // AGGRESSOR RECORDS
  // Which of the aggressor's bursts meet a full quota depends on decoder timing, so the model lists every
  // record the VNO may write. Each record in its ring is matched to the one of the same carrier, superframe
  // and slot and compared whole, with its sequence number equal to its ring position. A burst is matched at
  // most once, and on each carrier the records keep their burst order.
  task automatic check_candidates(input int unsigned v, input int unsigned count, output int unsigned matched);
    int fd;
    int number = 0;
    string line;
    string cand_line[$];
    logic [18:0] cand_key[$];
    bit cand_used[$];
    logic [63:0] mask[8];
    int last_found[8];
    matched = 0;
    for (int w = 0; w < 8; w++) mask[w] = '1;
    for (int c = 0; c < 8; c++) last_found[c] = -1;
    fd = $fopen({vectors, "/candidates.txt"}, "r");
    if (fd == 0) begin
      fail("no candidates.txt");
      return;
    end
    while ($fgets(line, fd)) begin
      string tokens  [$];
      string problem;
      number++;
      dbd_vector_pkg::split(line, tokens);
      if (tokens.size() == 0) continue;
      problem = record_problem(tokens);
      if (problem != "") begin
        fail($sformatf("candidates.txt line %0d: %s", number, problem));
        continue;
      end
      if (tokens[0] == "MASK") begin
        for (int w = 0; w < 8; w++) mask[w] = hex64(tokens[w+1]);
      end else if (tokens[0].atohex() == v) begin
        logic [63:0] first_word;
        first_word = hex64(tokens[2]);
        cand_line.push_back(line);
        cand_key.push_back(first_word[34:16]);
        cand_used.push_back(1'b0);
      end
    end
    $fclose(fd);

    for (int unsigned n = 0; n < count; n++) begin
      longint unsigned addr;
      logic [63:0] first_word;
      string tokens[$];
      int found = -1;
      addr = ring_address(v, n);
      first_word = memory.read_word(addr);
      checks++;
      if (!memory.written(addr)) begin
        fail($sformatf("VNO %0d record %0d never written", v, n));
        continue;
      end
      foreach (cand_key[c]) if (found < 0 && !cand_used[c] && cand_key[c] == first_word[34:16]) found = c;
      if (found < 0) begin
        fail($sformatf("VNO %0d record %0d (carrier %0d, superframe %0d, slot %0d) matches no burst of the model", v,
                       n, first_word[21:19], first_word[23:22], first_word[34:24]));
        continue;
      end
      cand_used[found] = 1'b1;
      matched++;
      if (found < last_found[first_word[21:19]])
        fail($sformatf("VNO %0d record %0d: carrier %0d records out of burst order", v, n, first_word[21:19]));
      last_found[first_word[21:19]] = found;
      if (first_word[15:0] != n[15:0])
        fail($sformatf("VNO %0d record %0d carries sequence number %0d", v, n, first_word[15:0]));
      dbd_vector_pkg::split(cand_line[found], tokens);
      for (int w = 0; w + 2 < tokens.size(); w++) begin
        logic [63:0] expected;
        logic [63:0] seen;
        logic [63:0] word_mask;
        expected  = hex64(tokens[w+2]);
        word_mask = (w < 8) ? mask[w] : '1;
        if (w == 0) word_mask[15:0] = '0;
        seen = memory.read_word(addr + 8 * w);
        checks++;
        if ((seen & word_mask) !== (expected & word_mask))
          fail($sformatf("VNO %0d record %0d word %0d: %h, expected %h", v, n, w, seen, expected));
      end
    end
  endtask

  function automatic real share_error(real share);
    return (share > 1.0) ? share - 1.0 : 1.0 - share;
  endfunction

  task automatic report_target();
    logic [31:0] counter;
    longint unsigned drops[NVNO];
    longint unsigned records_total = 0;
    longint unsigned drops_total = 0;
    longint unsigned iterations = 0;
    longint unsigned read_back = 0;
    for (int v = 0; v < NVNO; v++) begin
      drops[v] = 0;
      for (int k = 2; k <= 10; k++) begin
        apb.read(20'h00800 + v * 20'h40 + k * 4, counter);
        drops[v] += counter;
      end
      apb.read(20'h0082c + v * 20'h40, counter);
      records_total += counter;
      drops_total += drops[v];
      iterations += ring_iterations[v];
      read_back += ring_records[v];
    end

    if (target_kind == "throughput") begin
      checks++;
      if (drops_total != 0) fail($sformatf("throughput: %0d drops counted", drops_total));
      checks++;
      if (records_total != target_bursts)
        fail($sformatf("throughput: %0d records of %0d bursts", records_total, target_bursts));
      $display("TARGET throughput: %s, %s",
               $sformatf("%0d records of %0d bursts, %0d drops", records_total, target_bursts, drops_total),
               $sformatf("mean iterations %.2f at Es/N0 %.2f dB, decoder load %.1f%%",
                         read_back == 0 ? 0.0 : real'(iterations) / read_back, target_esno / 100.0,
                         100.0 * busy_clocks / (target_last - target_first)));
    end else if (target_kind == "isolation") begin
      longint unsigned prefix[$];
      real worst[2];
      longint unsigned worst_at[2];
      int unsigned windows = 0;
      int unsigned windows_total = 0;
      int unsigned disjoint = 0;
      longint unsigned next_free = 0;
      longint unsigned span;
      longint unsigned lost_b;
      int unsigned first = 0;
      int unsigned records_a;
      int unsigned matched_a;
      int unsigned below_cap = 0;
      worst[0] = 1.0;
      worst[1] = 1.0;
      worst_at[0] = 0;
      worst_at[1] = 0;
      span = both_backlogged.size();
      prefix.push_back(0);
      foreach (both_backlogged[t]) prefix.push_back(prefix[t] + both_backlogged[t]);
      for (longint unsigned start = 0; start + target_window <= span; start += target_step) begin
        longint unsigned served[2];
        longint unsigned total;
        windows_total++;
        if (prefix[start+target_window] - prefix[start] != target_window) continue;
        windows++;
        if (start >= next_free) begin
          disjoint++;
          next_free = start + target_window;
        end
        served[0] = 0;
        served[1] = 0;
        // service intervals are in time order, so skip those that end before the window
        while (first < service_end.size() && service_end[first] <= target_first + start) first++;
        for (int i = first; i < service_end.size(); i++) begin
          longint lo;
          longint hi;
          if (service_start[i] >= target_first + start + target_window) break;
          lo = (service_start[i] > target_first + start) ? service_start[i] : target_first + start;
          hi = (service_end[i] < target_first + start + target_window) ? service_end[i] :
              target_first + start + target_window;
          for (int k = 0; k < 2; k++) if (service_vno[i] == target_vno[k] && hi > lo) served[k] += hi - lo;
        end
        total = served[0] + served[1];
        for (int k = 0; k < 2; k++) begin
          real share;
          share = (total == 0) ? 0.0 : served[k] / (total / 2.0);
          if (share_error(share) > share_error(worst[k])) begin
            worst[k]    = share;
            worst_at[k] = target_first + start;
          end
        end
      end
      for (int k = 0; k < 2; k++) begin
        checks++;
        if (share_error(worst[k]) * 100.0 > target_tolerance)
          fail($sformatf("isolation: VNO %0d served %.3f of its half in the window at clock %0d",
                         target_vno[k], worst[k], worst_at[k]));
      end
      // enough disjoint windows with both VNOs backlogged, or the shares are never put to the test
      checks++;
      if (disjoint < target_windows)
        fail($sformatf("isolation: both VNOs backlogged in only %0d disjoint windows", disjoint));
      // every record of the aggressor must be one of the model's and stop at the cap
      apb.read(20'h00420 + target_vno[0] * 20'h40, counter);
      records_a = counter[15:0];
      check_candidates(target_vno[0], records_a, matched_a);
      for (int n = 0; n < records_a; n++) begin
        logic [63:0] word;
        word = memory.read_word(ring_address(target_vno[0], n) + 24);
        if (word[5:0] != target_cap) below_cap++;
      end
      checks++;
      if (records_a == 0 || below_cap != 0)
        fail($sformatf("isolation: %0d of %0d records of VNO %0d stop below the cap of %0d", below_cap, records_a,
                       target_vno[0], target_cap));
      lost_b = drops[target_vno[1]];
      apb.read(20'h00420 + target_vno[1] * 20'h40, counter);
      if (counter[15:0] < expected_count[target_vno[1]]) lost_b += expected_count[target_vno[1]] - counter[15:0];
      checks++;
      if (lost_b != 0) fail($sformatf("isolation: VNO %0d lost %0d bursts", target_vno[1], lost_b));
      $display("TARGET isolation: %s, %s, %s",
               $sformatf("%0d windows of %0d clocks with both VNOs backlogged (%0d disjoint, %0d in all)", windows,
                         target_window, disjoint, windows_total),
               $sformatf("worst share A %.3f at clock %0d, worst share B %.3f at clock %0d, B losses %0d", worst[0],
                         worst_at[0], worst[1], worst_at[1], lost_b),
               $sformatf("A records %0d with %0d below the cap and %0d matched to the model, A drops %0d, %s",
                         records_a, below_cap, matched_a, drops[target_vno[0]],
                         $sformatf("decoder load %.1f%%", 100.0 * busy_clocks / (target_last - target_first))));
    end else if (target_kind == "esno") begin
      real mean;
      real spread;
      // no accuracy is specified for the estimate, so the figures are reported only
      checks++;
      if (esno_count == 0) fail("esno: no record read back");
      mean   = (esno_count == 0) ? 0.0 : esno_sum / esno_count;
      spread = (esno_count == 0) ? 0.0 : esno_square / esno_count - mean * mean;
      spread = (spread > 0.0) ? $sqrt(spread) : 0.0;
      $display("TARGET esno: %0d records, channel Es/N0 %.2f dB, estimate mean %.2f dB, bias %.2f dB, spread %.2f dB",
               esno_count, target_esno / 100.0, mean, mean - target_esno / 100.0, spread);
    end
  endtask

  // Every counter and ring register at the end, into the software log.
  task automatic dump_registers(input bit drained);
    logic [31:0] rdata;
    $fdisplay(software_log, "%0d ADC", adc.first_clock);
    $fdisplay(software_log, "%0d END %0d", clock_count, drained);
    for (int v = 0; v < NVNO; v++) begin
      for (int k = 0; k < 16; k++) apb.read(20'h00800 + v * 20'h40 + k * 4, rdata);
      for (int offset = 'h04; offset <= 'h28; offset += 4) apb.read(20'h00400 + v * 20'h40 + offset, rdata);
    end
    apb.read(20'h00018, rdata);
    $fclose(software_log);
  endtask

  // SEQUENCE
  initial begin
    for (int v = 0; v < NVNO; v++) begin
      expected_count[v] = 0;
      ring_count[v] = 0;
      unchecked[v] = 0;
      ring_iterations[v] = 0;
      ring_records[v] = 0;
    end
    if (!$value$plusargs("vectors=%s", vectors)) vectors = ".";
    if (!$value$plusargs("watchdog=%d", watchdog_limit))
      watchdog_limit = count_lines({vectors, "/adc.txt"}) + DRAIN_CLOCKS;
    load_rings();
    load_target();
    adc.load_gaps({vectors, "/adc_gaps.txt"});
    if ($test$plusargs("portlog")) begin
      software_log = $fopen({vectors, "/software.txt"}, "w");
      if (software_log == 0) fail("cannot open software.txt");
      apb.log_fd = software_log;
      for (int v = 0; v < NVNO; v++) unchecked[v] = 1;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    power_on_access();
    load_time_base();

    fork
      run_script();
      adc.play({vectors, "/adc.txt"});
    join

    check_records(1'b1);
    begin
      bit drained;
      wait_drained(drained);
      check_records(1'b0);
      check_stats();
      check_accounting(drained);
      if (target_kind != "") report_target();
      if (software_log != 0) dump_registers(drained);
    end

    checks += apb.checks;
    if (errors == 0 && memory.errors == 0 && apb.errors == 0 && adc.errors == 0 && checks > 0) begin
      $display("PASS tb_top: %0d checks, %0d AXI bursts, %0d APB accesses", checks, memory.bursts, apb.accesses);
    end else begin
      $display("FAIL tb_top: %0d errors, %0d memory errors, %0d APB errors, %0d ADC errors, %0d checks", errors,
               memory.errors, apb.errors, adc.errors, checks);
    end
    $finish;
  end

endmodule
