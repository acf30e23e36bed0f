`timescale 1ns / 1ps

module tb_meet_out;

  `include "dbd_defs.vh"

  localparam int WATCHDOG = 20_000;

  `include "dbd_bench_clock.svh"
  `include "dbd_meet_case.svh"

  // DUT SIGNALS
  `include "dbd_out_signals.svh"
  `include "dbd_sch_out_signals.svh"

  dbd_out dut (.*);

  // Internal events are read at the ports of the bound probe, so only its bind names them. They
  // are used only to place a request in the clock of an event.
  wire release_next = dut.u_out_probe.rel_any;
  wire release_now = dut.u_out_probe.rel_evt_valid;
  wire release_ok = dut.u_out_probe.rel_evt_ok;
  wire access_now = dut.u_out_probe.reg_access;
  wire aw_load_now = dut.u_out_probe.aw_load;
  logic awvalid_last = 1'b0;

  always @(posedge clk) awvalid_last <= m_axi_awvalid;

  // CHECKS
  int checks = 0;

  task automatic check(input logic ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  // APB MASTER
  // A write takes effect at the end of the first clock of its access phase.
  task automatic apb_setup(input bit write, input logic [19:0] addr, input logic [31:0] data);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? 4'hF : 4'h0;
    pprot = 3'b010;
  endtask

  task automatic apb_access();
    tick();
    penable = 1'b1;
    #1;
  endtask

  logic [7:0] irq_at_answer;

  // Ends in the clock after the answer.
  task automatic apb_finish(output logic [31:0] rdata);
    tick();
    check(pready, "region 0 access did not answer in its second access clock");
    check(!pslverr, $sformatf("PSLVERR on %05h", paddr));
    rdata = prdata;
    irq_at_answer = irq;
    tick();
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [19:0] addr, input logic [31:0] data);
    logic [31:0] r;
    apb_setup(1'b1, addr, data);
    apb_access();
    apb_finish(r);
  endtask

  task automatic rd(input logic [19:0] addr, output logic [31:0] data);
    apb_setup(1'b0, addr, 32'd0);
    apb_access();
    apb_finish(data);
  endtask

  task automatic rd_check(input logic [19:0] addr, input logic [31:0] mask, input logic [31:0] exp,
                          input string what);
    logic [31:0] r;
    rd(addr, r);
    check((r & mask) === exp, $sformatf("%s: read %05h = %08h, expected %08h under %08h",
                                         what, addr, r, exp, mask));
  endtask

  task automatic meet(input bit hit, input string what);
    check(hit, $sformatf("%s: the request missed its clock", what));
  endtask

  function automatic logic [19:0] vreg(input int v, input int ofs);
    return 20'h00400 + v * 20'h40 + ofs;
  endfunction

  function automatic logic [19:0] creg(input int v, input int k);
    return 20'h00800 + v * 20'h40 + 4 * k;
  endfunction

  localparam logic [19:0] CTRL = 20'h00004;
  localparam logic [19:0] STATUS = 20'h00008;
  localparam logic [19:0] MF_OVF = 20'h00014;
  localparam int VNO_CTRL = 8'h00;
  localparam int VNO_STATUS = 8'h04;
  localparam int VNO_IRQ_MASK = 8'h08;
  localparam int RING_BASE = 8'h18;
  localparam int RING_CFG = 8'h1C;
  localparam int RING_PROD = 8'h20;
  localparam int RING_CONS = 8'h24;

  // EVENTS AND RECORDS
  task automatic reserve(input int v);
    sch_resv_valid = 1'b1;
    sch_resv_vno = v[2:0];
    tick();
    sch_resv_valid = 1'b0;
  endtask

  int next_desc = 0;

  // One record of VNO v with no payload, so it is the 8 metadata beats in one burst.
  task automatic send_record(input int v);
    sch_rec_desc = next_desc[6:0];
    sch_rec_page = next_desc[6:0];
    next_desc++;
    sch_rec_vno = v[2:0];
    sch_rec_car = 3'd0;
    sch_rec_sfn = 2'd1;
    sch_rec_slot = 11'd5;
    sch_rec_modcod = 3'd2;
    sch_rec_mod = 2'd0;
    sch_rec_code = 4'd1;
    sch_rec_long = 1'b0;
    sch_rec_sftime = 48'd1000;
    sch_rec_esno = 16'd512;
    sch_rec_timing = 32'd0;
    sch_rec_freq = 24'd0;
    sch_rec_iters = 6'd4;
    sch_rec_synd_ok = 1'b1;
    sch_rec_crc_ok = 1'b1;
    sch_rec_clocks = 20'd500;
    sch_rec_bytes = 16'd0;
    sch_rec_valid = 1'b1;
    tick();
    sch_rec_valid = 1'b0;
  endtask

  task automatic ring_setup(input int v, input int log2);
    wr(vreg(v, RING_BASE), 32'h0010_0000 * (v + 1));
    wr(vreg(v, RING_CFG), {16'd0, 8'd1, 4'd0, log2[3:0]});
    wr(vreg(v, RING_CONS), 32'd0);
    wr(vreg(v, VNO_CTRL), 32'd1);
  endtask

  // AXI SUBORDINATE
  // Addresses and data are taken at once unless held. A burst is owed its response once its address
  // and its last beat are both taken, and an ID is answered in burst order, by the tests or, with
  // auto_okay, one OKAY per owed burst.
  bit hold_aw = 1'b0;
  int aw_seen[8];
  int done_seen[8];  // bursts with address and last beat taken
  int aw_total = 0;
  int beats_total = 0;
  logic [2:0] aw_open[$];  // addresses waiting for their last beat
  int last_ahead = 0;  // last beats ahead of their address
  logic [2:0] owed[$];  // IDs of complete bursts not yet answered, oldest first
  bit auto_okay = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_open.delete();
      last_ahead = 0;
      owed.delete();
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        aw_seen[m_axi_awid]++;
        aw_total++;
        aw_open.push_back(m_axi_awid);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        beats_total++;
        if (m_axi_wlast) last_ahead++;
      end
      while (aw_open.size() != 0 && last_ahead != 0) begin
        done_seen[aw_open[0]]++;
        owed.push_back(aw_open.pop_front());
        last_ahead--;
      end
    end
  end

  initial begin
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bvalid = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    forever begin
      tick();
      m_axi_awready = !hold_aw;
      m_axi_wready = 1'b1;
      if (auto_okay && owed.size() != 0 && !m_axi_bvalid) begin
        m_axi_bvalid = 1'b1;
        m_axi_bid = owed.pop_front();
        m_axi_bresp = 2'b00;
      end else if (auto_okay) begin
        m_axi_bvalid = 1'b0;
      end
    end
  end

  // Presents the response of the oldest owed burst of VNO v in the current clock and removes it
  // after the clock.
  task automatic respond(input int v, input logic [1:0] resp);
    int index[$];
    index = owed.find_first_index(id) with (id == v[2:0]);
    if (index.size() == 0) begin
      fail($sformatf("response for VNO %0d asked with no burst of it waiting", v));
      return;
    end
    owed.delete(index[0]);
    check(m_axi_bready, "BREADY low outside reset");
    m_axi_bvalid = 1'b1;
    m_axi_bid = v[2:0];
    m_axi_bresp = resp;
    fork
      begin
        tick();
        m_axi_bvalid = 1'b0;
      end
    join_none
    #0;
  endtask

  // Waits until VNO v has count bursts with their addresses and last beats taken.
  task automatic wait_bursts(input int v, input int count);
    int guard = 0;
    while (done_seen[v] < count) begin
      tick();
      if (++guard > 500) begin
        fail($sformatf("VNO %0d completed %0d bursts, expected %0d", v, done_seen[v], count));
        return;
      end
    end
    tick(4);
  endtask

  task automatic wait_release_next();
    int guard = 0;
    while (!release_next) begin
      tick();
      if (++guard > 200) begin
        fail("no record release");
        return;
      end
    end
  endtask

  // CASES
  task automatic t_stats_at_increment();
    logic [31:0] r;
    for (int n = 0; n < 3; n++) begin
      det_evt0_valid = 1'b1;
      det_evt0_vno = 3'd2;
      det_evt0_code = DBD_EVT_NO_DETECT;
      tick();
      det_evt0_valid = 1'b0;
      tick();
    end
    tick(4);

    // the event enters the counter at the end of the clock after the port clock
    det_evt0_valid = 1'b1;
    apb_setup(1'b0, creg(2, DBD_EVT_NO_DETECT), 32'd0);
    apb_access();
    det_evt0_valid = 1'b0;
    meet(dut.u_out_probe.evt0_valid && access_now, "counter read at its increment");
    apb_finish(r);
    tick();
    check(r === 32'd3, $sformatf("read at the increment gave %0d, expected 3", r));
    rd_check(creg(2, DBD_EVT_NO_DETECT), 32'hFFFF_FFFF, 32'd4, "next read");
  endtask

  task automatic t_stats_same_clock();
    {det_evt0_valid, det_evt1_valid, hdr_evt_valid, sch_evt_valid} = 4'hF;
    {det_evt0_vno, det_evt1_vno, hdr_evt_vno, sch_evt_vno} = {4{3'd5}};
    {det_evt0_code, det_evt1_code, hdr_evt_code, sch_evt_code} = {4{DBD_EVT_HDR_MISMATCH}};
    tick();
    {det_evt0_valid, det_evt1_valid, hdr_evt_valid, sch_evt_valid} = 4'h0;
    tick(4);
    rd_check(creg(5, DBD_EVT_HDR_MISMATCH), 32'hFFFF_FFFF, 32'd4, "four events in one clock");
  endtask

  task automatic t_ovf_clear_at_pulse();
    mf_ovf = 8'h08;
    tick();
    mf_ovf = 8'h00;
    tick(2);
    rd_check(MF_OVF, 32'hFF, 32'h08, "overflow flag");

    apb_setup(1'b1, MF_OVF, 32'h08);
    apb_access();
    mf_ovf = 8'h08;
    fork
      begin
        tick();
        mf_ovf = 8'h00;
      end
    join_none
    meet(access_now && mf_ovf[3], "MF_OVF clear at a pulse");
    begin
      logic [31:0] r;
      apb_finish(r);
    end
    rd_check(MF_OVF, 32'hFF, 32'h08, "flag after a clear that met a pulse");
    rd_check(20'h00100 + 3 * 20'h20 + 20'h18, 32'hFFFF, 32'd2, "overflow count");
    wr(MF_OVF, 32'h08);
    rd_check(MF_OVF, 32'hFF, 32'h00, "flag after a plain clear");
  endtask

  // Raises VNO v's DROP status two clocks from now with a drop event.
  task automatic drop_event(input int v);
    det_evt0_valid = 1'b1;
    det_evt0_vno = v[2:0];
    det_evt0_code = DBD_EVT_NO_DETECT;
    tick();
    det_evt0_valid = 1'b0;
  endtask

  task automatic t_w1c_at_set();
    logic [31:0] r;
    drop_event(4);
    tick(4);
    rd_check(vreg(4, VNO_STATUS), 32'h7, 32'h4, "DROP set");

    drop_event(4);
    tick();
    apb_setup(1'b1, vreg(4, VNO_STATUS), 32'h4);
    apb_access();
    meet(dut.u_out_probe.set_drop[4] && access_now, "W1C at the set");
    apb_finish(r);
    tick();
    rd_check(vreg(4, VNO_STATUS), 32'h7, 32'h4, "DROP after a clear that met a set");
    wr(vreg(4, VNO_STATUS), 32'h4);
    rd_check(vreg(4, VNO_STATUS), 32'h7, 32'h0, "DROP after a plain clear");
  endtask

  task automatic t_mask_at_set();
    logic [31:0] r;
    drop_event(6);
    tick();
    apb_setup(1'b1, vreg(6, VNO_IRQ_MASK), 32'h4);
    apb_access();
    meet(dut.u_out_probe.set_drop[6] && access_now, "mask write at the set");
    apb_finish(r);
    check(!irq_at_answer[6], "irq in the first clock after the mask and status change");
    check(irq[6], "irq not raised in the second clock after the mask and status change");
    tick(3);
    check(irq[6], "irq fell");
  endtask

  task automatic t_cons_at_prod();
    logic [31:0] r;
    ring_setup(1, 0);
    reserve(1);
    tick(2);
    check(!out_ring_avail[1], "one-entry ring still available after its reservation");
    send_record(1);
    wait_bursts(1, 1);
    respond(1, 2'b00);
    wait_release_next();
    apb_setup(1'b1, vreg(1, RING_CONS), 32'd1);
    apb_access();
    meet(release_now && release_ok && access_now, "RING_CONS write at the producer advance");
    apb_finish(r);
    tick();
    rd_check(vreg(1, RING_PROD), 32'hFFFF, 32'd1, "RING_PROD");
    rd_check(vreg(1, RING_CONS), 32'hFFFF, 32'd1, "RING_CONS");
    check(out_ring_avail[1], "entry freed by the consumer write not available");
    reserve(1);
    tick(2);
    check(!out_ring_avail[1], "ring available after the entry was reserved again");
  endtask

  task automatic t_cons_at_reservation();
    logic [31:0] r;
    ring_setup(1, 1);
    reserve(1);
    send_record(1);
    wait_bursts(1, 1);
    respond(1, 2'b00);
    tick(8);
    rd_check(vreg(1, RING_PROD), 32'hFFFF, 32'd1, "RING_PROD");
    check(out_ring_avail[1], "two-entry ring with one record not available");

    apb_setup(1'b1, vreg(1, RING_CONS), 32'd1);
    apb_access();
    sch_resv_valid = 1'b1;
    sch_resv_vno = 3'd1;
    fork
      begin
        tick();
        sch_resv_valid = 1'b0;
      end
    join_none
    meet(access_now && sch_resv_valid, "RING_CONS write at a reservation");
    apb_finish(r);
    check(out_ring_avail[1], "ring full after one reservation and the consumer write");
    reserve(1);
    tick(2);
    check(!out_ring_avail[1], "ring available with both entries reserved");
  endtask

  // Starts a record of VNO 3 with no response yet and returns when its burst has been sent.
  task automatic records_in_flight(input int count);
    ring_setup(3, 2);
    for (int n = 0; n < count; n++) reserve(3);
    for (int n = 0; n < count; n++) send_record(3);
    wait_bursts(3, count);
  endtask

  task automatic drain_and_check_halted(input bit halted, input string what);
    tick(20);
    rd_check(vreg(3, VNO_STATUS), 32'h102, {23'd0, halted, 8'h02}, what);
    rd_check(vreg(3, RING_PROD), 32'hFFFF, 32'd0, {what, ", RING_PROD"});
  endtask

  task automatic t_restart_at_release();
    logic [31:0] r;
    records_in_flight(1);
    respond(3, 2'b10);
    wait_release_next();
    apb_setup(1'b1, vreg(3, VNO_CTRL), 32'h3);
    apb_access();
    meet(release_now && !release_ok && access_now, "RESTART at the release");
    apb_finish(r);
    drain_and_check_halted(1'b0, "RESTART at the release of the last record");
    rd_check(creg(3, DBD_EVT_BUS_ERROR), 32'hFFFF_FFFF, 32'd1, "bus error drops");
  endtask

  task automatic t_restart_at_bus_error();
    logic [31:0] r;
    records_in_flight(2);
    respond(3, 2'b10);
    tick(6);
    apb_setup(1'b1, vreg(3, VNO_CTRL), 32'h3);
    apb_access();
    respond(3, 2'b10);
    meet(dut.u_out_probe.ring_halted[3] && access_now && m_axi_bvalid, "RESTART at an error response");
    apb_finish(r);
    drain_and_check_halted(1'b0, "RESTART in the clock of a later error response");
    rd_check(creg(3, DBD_EVT_BUS_ERROR), 32'hFFFF_FFFF, 32'd2, "bus error drops");
  endtask

  task automatic t_restart_before_late_error();
    logic [31:0] r;
    records_in_flight(2);
    respond(3, 2'b10);
    tick(6);
    apb_setup(1'b1, vreg(3, VNO_CTRL), 32'h3);
    apb_access();
    meet(dut.u_out_probe.ring_halted[3] && access_now, "RESTART of a halted ring");
    apb_finish(r);
    tick(2);
    respond(3, 2'b10);
    drain_and_check_halted(1'b0, "RESTART before the error response of a record in flight");
    rd_check(creg(3, DBD_EVT_BUS_ERROR), 32'hFFFF_FFFF, 32'd2, "bus error drops");
  endtask

  task automatic t_restart_at_halting_error();
    logic [31:0] r;
    records_in_flight(1);
    apb_setup(1'b1, vreg(3, VNO_CTRL), 32'h3);
    apb_access();
    respond(3, 2'b10);
    meet(!dut.u_out_probe.ring_halted[3] && access_now && m_axi_bvalid,
         "RESTART at the halting error response");
    apb_finish(r);
    drain_and_check_halted(1'b1, "RESTART in the clock of the error that halts the ring");
  endtask

  task automatic t_disable_at_release();
    logic [31:0] r;
    ring_setup(1, 2);
    reserve(1);
    send_record(1);
    wait_bursts(1, 1);
    respond(1, 2'b00);
    wait_release_next();
    apb_setup(1'b1, vreg(1, VNO_CTRL), 32'h0);
    apb_access();
    meet(release_now && release_ok && access_now, "disable at the release");
    apb_finish(r);
    tick(4);
    check(!out_ring_avail[1], "disabled VNO still takes reservations");
    rd_check(vreg(1, RING_PROD), 32'hFFFF, 32'd1, "RING_PROD");
    rd_check(vreg(1, VNO_STATUS), 32'h107, 32'h001, "RECORD set, no error, not halted");
    rd_check(creg(1, DBD_EVT_RECORD), 32'hFFFF_FFFF, 32'd1, "records written");
    rd_check(creg(1, DBD_EVT_BUS_ERROR), 32'hFFFF_FFFF, 32'd0, "bus error drops");
  endtask

  task automatic t_disable_at_bus_error();
    logic [31:0] r;
    records_in_flight(1);
    apb_setup(1'b1, vreg(3, VNO_CTRL), 32'h0);
    apb_access();
    respond(3, 2'b10);
    meet(access_now && m_axi_bvalid, "disable at an error response");
    apb_finish(r);
    drain_and_check_halted(1'b1, "disable in the clock of an error response");
    rd_check(creg(3, DBD_EVT_BUS_ERROR), 32'hFFFF_FFFF, 32'd1, "bus error drops");
    wr(vreg(3, VNO_CTRL), 32'h1);
    tick(4);
    check(!out_ring_avail[3], "halted ring available after the enable alone");
    wr(vreg(3, VNO_CTRL), 32'h3);
    tick(6);
    rd_check(vreg(3, VNO_STATUS), 32'h100, 32'h000, "HALTED after RESTART");
    check(out_ring_avail[3], "ring not available after RESTART");
  endtask

  task automatic t_stop_at_burst_start();
    logic [31:0] r;
    int guard;
    int aw_at_stop;
    ring_setup(0, 2);
    ring_setup(1, 2);
    ring_setup(2, 2);
    hold_aw = 1'b1;
    for (int v = 0; v < 3; v++) reserve(v);
    for (int v = 0; v < 3; v++) send_record(v);

    guard = 0;
    while (!aw_load_now) begin
      tick();
      if (++guard > 200) begin
        fail("no burst");
        return;
      end
    end
    apb_setup(1'b1, CTRL, 32'h1);
    apb_access();
    meet(m_axi_awvalid && !awvalid_last && access_now && aw_total == 0,
         "AXI_STOP at the first AWVALID");
    apb_finish(r);
    aw_at_stop = aw_total;
    tick(2);
    check(m_axi_awvalid, "AWVALID withdrawn after AXI_STOP");
    hold_aw = 1'b0;
    auto_okay = 1'b1;
    tick(120);
    check(aw_seen[0] == 1, $sformatf("the burst started at AXI_STOP was sent %0d times", aw_seen[0]));
    check(beats_total == 8 * aw_total, $sformatf("%0d beats for %0d bursts", beats_total, aw_total));
    check(aw_seen[2] == 0, "a record not yet begun was started under AXI_STOP");
    rd_check(STATUS, 32'h1, 32'h1, "AXI_IDLE under AXI_STOP");
    wr(CTRL, 32'h0);
    tick(60);
    check(aw_seen[2] == 1, "record held by AXI_STOP not sent after the clear");
  endtask

  task automatic t_record_at_unhalt();
    int guard = 0;
    ring_setup(3, 2);
    reserve(3);
    reserve(3);
    send_record(3);
    wait_bursts(3, 1);
    respond(3, 2'b10);
    tick(8);
    wr(vreg(3, VNO_CTRL), 32'h3);

    // the record arrives in the clock in which HALTED clears
    while (!(dut.u_out_probe.ring_halted[3] && dut.u_out_probe.restart_pend[3] &&
             dut.u_out_probe.s_valid[3*2+:2] == 2'b00 && !dut.u_out_probe.queue_nonempty[3])) begin
      tick();
      if (++guard > 50) begin
        fail("HALTED never clears");
        return;
      end
    end
    send_record(3);
    check(!dut.u_out_probe.ring_halted[3], "HALTED did not clear in the record's clock");
    auto_okay = 1'b1;
    wait_bursts(3, 2);
    tick(10);
    rd_check(vreg(3, RING_PROD), 32'hFFFF, 32'd1, "RING_PROD");
    rd_check(creg(3, DBD_EVT_RECORD), 32'hFFFF_FFFF, 32'd1, "records written");
    rd_check(creg(3, DBD_EVT_BUS_ERROR), 32'hFFFF_FFFF, 32'd1, "bus error drops");
  endtask

  // Releases of record B of bus_error_at_record_start, by port.
  int b_desc = -1;
  int b_released_bad = 0;
  int b_released_good = 0;

  always @(posedge clk) begin
    if (rst_n && out_rel_valid && b_desc >= 0 && out_rel_desc == b_desc[6:0]) begin
      if (out_rel_err) b_released_bad++;
      else b_released_good++;
    end
  end

  // A waits for its response while B starts, and A's SLVERR comes in the clock in which B's start
  // reaches the tracker. Both must end as 'bus error' with RING_PROD left at 0. B is sent only
  // after A's last beat, because a response may not come before it.
  task automatic t_bus_error_at_record_start();
    int guard = 0;
    ring_setup(3, 2);
    reserve(3);
    reserve(3);
    send_record(3);
    wait_bursts(3, 1);
    b_desc = next_desc;
    send_record(3);

    while (!(dut.u_out_probe.start_valid && dut.u_out_probe.start_vno == 3'd3 &&
             dut.u_out_probe.start_desc == b_desc[6:0])) begin
      tick();
      if (++guard > 200) begin
        fail("record B never started");
        return;
      end
    end
    check(aw_seen[3] == 1, $sformatf("A sent %0d bursts before B's start, expected 1", aw_seen[3]));
    respond(3, 2'b10);
    meet(dut.u_out_probe.start_valid && dut.u_out_probe.start_vno == 3'd3 &&
         dut.u_out_probe.start_desc == b_desc[6:0] && dut.u_out_probe.s_valid[3*2+:2] == 2'b01 &&
         dut.u_out_probe.s_all[3*2] && dut.u_out_probe.s0_wait[3*4+:4] == 1 &&
         dut.u_out_probe.resp_valid && dut.u_out_probe.resp_err && dut.u_out_probe.resp_vno == 3'd3,
         "SLVERR for A in the clock of B's start");
    $display("aim: B start and A SLVERR at cycle %0d", cycle);

    auto_okay = 1'b1;
    tick(60);
    check(b_released_good == 0, "record B released as good");
    check(b_released_bad == 1, $sformatf("record B released %0d times as an error, expected 1",
                                          b_released_bad));
    rd_check(vreg(3, RING_PROD), 32'hFFFF, 32'd0, "RING_PROD");
    rd_check(vreg(3, VNO_STATUS), 32'h103, 32'h102, "HALTED and BUS_ERROR set, RECORD clear");
    rd_check(creg(3, DBD_EVT_BUS_ERROR), 32'hFFFF_FFFF, 32'd2, "bus error drops");
    rd_check(creg(3, DBD_EVT_RECORD), 32'hFFFF_FFFF, 32'd0, "records written");
  endtask

  // A waits for its response when B is picked to start, and A's SLVERR comes in that clock. The
  // RESTART written in the next clock is taken, but B is still in out, so HALTED must stay set
  // until B is released as 'bus error'.
  task automatic t_restart_after_error_at_pick();
    logic [31:0] r;
    int guard = 0;
    ring_setup(3, 2);
    reserve(3);
    reserve(3);
    send_record(3);
    wait_bursts(3, 1);
    b_desc = next_desc;
    send_record(3);

    while (!(dut.u_out_probe.pick_start && dut.u_out_probe.pick_vno == 3'd3 &&
             dut.u_out_probe.store_raddr == b_desc[6:0])) begin
      tick();
      if (++guard > 200) begin
        fail("record B never picked");
        return;
      end
    end
    respond(3, 2'b10);
    meet(dut.u_out_probe.s_valid[3*2+:2] == 2'b01 && dut.u_out_probe.s_all[3*2] &&
         dut.u_out_probe.s0_wait[3*4+:4] == 1,
         "SLVERR for A in the clock B is picked");
    apb_setup(1'b1, vreg(3, VNO_CTRL), 32'h3);
    apb_access();
    meet(access_now && dut.u_out_probe.ring_halted[3], "RESTART in the first halted clock");
    $display("aim: B picked and A SLVERR at cycle %0d", cycle - 1);
    apb_finish(r);

    auto_okay = 1'b1;
    tick(60);
    check(b_released_good == 0, "record B released as good");
    check(b_released_bad == 1, $sformatf("record B released %0d times as an error, expected 1",
                                         b_released_bad));
    rd_check(vreg(3, RING_PROD), 32'hFFFF, 32'd0, "RING_PROD");
    rd_check(vreg(3, VNO_STATUS), 32'h107, 32'h006, "BUS_ERROR and DROP set, RECORD and HALTED clear");
    rd_check(creg(3, DBD_EVT_BUS_ERROR), 32'hFFFF_FFFF, 32'd2, "bus error drops");
    rd_check(creg(3, DBD_EVT_RECORD), 32'hFFFF_FFFF, 32'd0, "records written");
  endtask

  // RUN
  string test_name;

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    pprot = 0;
    {mf_cfg_ready, btp_cfg_ready, det_cfg_ready, hdr_cfg_ready, ldpc_cfg_ready} = '0;
    {mf_cfg_err, btp_cfg_err, det_cfg_err, hdr_cfg_err, ldpc_cfg_err} = '0;
    {mf_cfg_rdata, btp_cfg_rdata, det_cfg_rdata, hdr_cfg_rdata, ldpc_cfg_rdata} = '0;
    {det_evt0_valid, det_evt1_valid, hdr_evt_valid, sch_evt_valid, btp_ooo_valid} = '0;
    {det_evt0_vno, det_evt1_vno, hdr_evt_vno, sch_evt_vno, btp_ooo_vno} = '0;
    {det_evt0_code, det_evt1_code, hdr_evt_code, sch_evt_code} = '0;
    sch_dstat_valid = 0;
    sch_dstat_vno = 0;
    sch_dstat_clocks = 0;
    sch_dstat_iters = 0;
    mf_ovf = 0;
    sch_resv_valid = 0;
    sch_resv_vno = 0;
    sch_unresv_valid = 0;
    sch_unresv_vno = 0;
    sch_rec_valid = 0;
    sch_out_gnt = 0;
    sch_out_rvalid = 0;
    sch_out_rdata = '0;
    sch_vno_idle = 8'hFF;
    sch_vno_pages = '0;

    test_name = case_name();
    reset_dut();
    case (test_name)
      "stats_at_increment": t_stats_at_increment();
      "stats_same_clock": t_stats_same_clock();
      "ovf_clear_at_pulse": t_ovf_clear_at_pulse();
      "w1c_at_set": t_w1c_at_set();
      "mask_at_set": t_mask_at_set();
      "cons_at_prod": t_cons_at_prod();
      "cons_at_reservation": t_cons_at_reservation();
      "restart_at_release": t_restart_at_release();
      "restart_at_bus_error": t_restart_at_bus_error();
      "restart_before_late_error": t_restart_before_late_error();
      "restart_at_halting_error": t_restart_at_halting_error();
      "disable_at_release": t_disable_at_release();
      "disable_at_bus_error": t_disable_at_bus_error();
      "stop_at_burst_start": t_stop_at_burst_start();
      "record_at_unhalt": t_record_at_unhalt();
      "bus_error_at_record_start": t_bus_error_at_record_start();
      "restart_after_error_at_pick": t_restart_after_error_at_pick();
      default: fail($sformatf("unknown case '%s'", test_name));
    endcase
    $display("%0d checks", checks);
    end_case("tb_meet_out", test_name);
  end

endmodule
