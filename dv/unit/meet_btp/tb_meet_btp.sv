`timescale 1ns / 1ps

module tb_meet_btp;

  `include "dbd_defs.vh"

  localparam int WATCHDOG = 20_000;

  `include "dbd_bench_clock.svh"
  `include "dbd_meet_case.svh"

  // DUT SIGNALS
  logic ddc_sf_pulse;
  logic [1:0] ddc_sfn;
  logic [7:0] cfg_car_en;
  logic [8*24-1:0] cfg_car_cps;
  logic [8*24-1:0] cfg_car_dueofs;
  logic [7:0] cfg_vno_en;
  logic [13:0] cfg_addr;
  logic [31:0] cfg_wdata;
  logic cfg_write;
  logic cfg_btp_valid;
  logic btp_cfg_ready;
  logic [31:0] btp_cfg_rdata;
  logic btp_cfg_err;
  logic btp_win_valid;
  logic [2:0] btp_win_car;
  logic [2:0] btp_win_vno;
  logic [10:0] btp_win_slot;
  logic [23:0] btp_win_start;
  logic [15:0] btp_win_len;
  logic [7:0] btp_win_mcmask;
  logic [1:0] btp_win_sfn;
  logic btp_ooo_valid;
  logic [2:0] btp_ooo_vno;

  // Internal signals are read at the ports of the bound checker, so only its bind names them.
  dbd_btp dut (.*);

  // CHECKS
  int checks = 0;

  task automatic check(input logic ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  // WINDOWS SEEN
  typedef struct {
    int sfn;
    int slot;
    int start;
    int mcmask;
    int car;
  } win_t;
  win_t windows[$];

  always @(posedge clk) begin
    if (rst_n && btp_win_valid) begin
      win_t w;
      w.sfn = btp_win_sfn;
      w.slot = btp_win_slot;
      w.start = btp_win_start;
      w.mcmask = btp_win_mcmask;
      w.car = btp_win_car;
      windows.push_back(w);
    end
  end

  task automatic expect_window(input int index, input int sfn, input int slot, input int start,
                               input int mcmask);
    check(windows.size() > index, $sformatf("window %0d missing", index));
    if (windows.size() <= index) return;
    check(windows[index].sfn == sfn && windows[index].slot == slot &&
          windows[index].start == start && windows[index].mcmask == mcmask &&
          windows[index].car == 2,
          $sformatf("window %0d: sfn %0d slot %0d start %0d mask %02h car %0d, expected %0d %0d %0d %02h 2",
                    index, windows[index].sfn, windows[index].slot, windows[index].start,
                    windows[index].mcmask, windows[index].car, sfn, slot, start, mcmask));
  endtask

  // CONFIGURATION BUS
  task automatic cfg_begin(input bit write, input logic [13:0] addr, input logic [31:0] data);
    cfg_btp_valid = 1'b1;
    cfg_write = write;
    cfg_addr = addr;
    cfg_wdata = data;
  endtask

  task automatic cfg_end(output bit err, output logic [31:0] rdata);
    int guard = 0;
    while (!btp_cfg_ready) begin
      tick();
      if (++guard > 3) begin
        fail($sformatf("no answer to %04h within 3 clocks", cfg_addr));
        break;
      end
    end
    err = btp_cfg_err;
    rdata = btp_cfg_rdata;
    tick();
    cfg_btp_valid = 1'b0;
    tick();
  endtask

  task automatic cfg_wr(input logic [13:0] addr, input logic [31:0] data, input bit exp_err = 0);
    bit err;
    logic [31:0] r;
    cfg_begin(1'b1, addr, data);
    tick();
    cfg_end(err, r);
    check(err == exp_err, $sformatf("write %04h: error %0d, expected %0d", addr, err, exp_err));
  endtask

  task automatic cfg_check(input logic [13:0] addr, input logic [31:0] exp);
    bit err;
    logic [31:0] r;
    cfg_begin(1'b0, addr, 32'd0);
    tick();
    cfg_end(err, r);
    check(!err && r === exp, $sformatf("read %04h = %08h (error %0d), expected %08h", addr, r, err, exp));
  endtask

  localparam logic [13:0] REGS = 14'h1000;
  localparam int BASE = 0;
  localparam int CAP = 1;
  localparam int CTRL = 2;
  localparam int STATUS = 3;
  localparam int COUNT0 = 4;
  localparam int COUNT1 = 5;

  function automatic logic [13:0] vreg(input int v, input int r);
    return REGS + 14'(8 * v + r);
  endfunction

  function automatic logic [31:0] entry_low(input int start, input int len);
    return {len[7:0], start[23:0]};
  endfunction

  function automatic logic [31:0] entry_high(input int len, input int mcmask);
    return {13'd0, 3'd2, mcmask[7:0], len[15:8]};
  endfunction

  task automatic write_entry(input int e, input int start, input int mcmask);
    cfg_wr(14'(2 * e), entry_low(start, 64));
    cfg_wr(14'(2 * e + 1), entry_high(64, mcmask));
  endtask

  task automatic strobe(input int sfn);
    ddc_sf_pulse = 1'b1;
    ddc_sfn = sfn[1:0];
    tick();
    ddc_sf_pulse = 1'b0;
  endtask

  // VNO 1 owns entries 8 to 15, bank 0 from 8 and bank 1 from 12. Bank 1 is filled and
  // swapped in, so the scan of superframe 1 reads bank 1 and bank 0 is the shadow.
  task automatic plan_setup(input int count, input int starts[4], input int masks[4]);
    cfg_wr(vreg(1, BASE), 32'd8);
    cfg_wr(vreg(1, CAP), 32'd4);
    for (int n = 0; n < count; n++) write_entry(12 + n, starts[n], masks[n]);
    cfg_wr(vreg(1, COUNT1), count);
    cfg_wr(vreg(1, CTRL), 32'd1);
    cfg_vno_en[1] = 1'b1;
    tick(2);
  endtask

  // SCAN READ MEETING AN ACCESS
  // Called in the clock of the scan's first load after the strobe, with an access presented in it. The
  // access takes the RAM port, so the load must be granted in the next clock and not in this one.
  logic load_req_before;
  always @(posedge clk) load_req_before <= dut.u_btp_sva.load_req;

  task automatic wait_scan_read(output bit found);
    int guard = 0;
    found = 1'b0;
    while (!dut.u_btp_sva.load_req) begin
      tick();
      if (++guard > 200) begin
        fail("the scan never reads the plan");
        return;
      end
    end
    found = 1'b1;
  endtask

  task automatic scan_read_held(input string what);
    logic met;
    #1;
    met = cfg_btp_valid && dut.u_btp_sva.load_req && !load_req_before &&
          dut.u_btp_sva.load_vno == 3'd1;
    check(met, {what, " and scan read: the requests missed their clock"});
    if (met)
      check(!dut.u_btp_sva.load_gnt, {what, " and scan read: the load was granted in the clock of the access"});
    tick();
    check(dut.u_btp_sva.load_req && dut.u_btp_sva.load_gnt && dut.u_btp_sva.load_vno == 3'd1,
          {what, " and scan read: the load was not granted in the next clock"});
  endtask

  // CASES
  task automatic t_plan_write_at_scan_read();
    int starts[4] = '{100, 140, 180, 0};
    int masks[4] = '{8'h01, 8'h02, 8'h04, 0};
    int guard = 0;
    bit err;
    logic [31:0] r;
    plan_setup(3, starts, masks);
    strobe(1);
    cfg_wr(14'(2 * 8), entry_low(300, 64));
    while (!dut.u_btp_sva.load_req) begin
      tick();
      if (++guard > 200) begin
        fail("the scan never reads the plan");
        return;
      end
    end
    cfg_begin(1'b1, 14'(2 * 8 + 1), entry_high(64, 8'h80));
    #1;
    check(dut.u_btp_sva.cfg_ram_write && dut.u_btp_sva.load_req && dut.u_btp_sva.load_vno == 3'd1,
          "shadow entry write and scan read: the requests missed their clock");
    scan_read_held("shadow entry write");
    cfg_end(err, r);
    check(!err, "shadow entry write refused");
    tick(300);
    check(windows.size() == 3, $sformatf("%0d windows, expected 3", windows.size()));
    for (int n = 0; n < 3; n++) expect_window(n, 1, n, starts[n], masks[n]);
    cfg_check(14'(2 * 8), entry_low(300, 64));
    cfg_check(14'(2 * 8 + 1), entry_high(64, 8'h80));
  endtask

  // The scan reads entry 12, the first of the active bank, while the same entry's upper word is read.
  task automatic t_plan_read_at_scan_read();
    int starts[4] = '{100, 140, 180, 0};
    int masks[4] = '{8'h01, 8'h02, 8'h04, 0};
    bit found;
    bit err;
    logic [31:0] r;
    plan_setup(3, starts, masks);
    strobe(1);
    wait_scan_read(found);
    if (!found) return;
    cfg_begin(1'b0, 14'(2 * 12 + 1), 32'd0);
    scan_read_held("plan read");
    cfg_end(err, r);
    check(!err && r === entry_high(64, masks[0]),
          $sformatf("plan read at the scan read = %08h (error %0d), expected %08h", r, err, entry_high(64, masks[0])));
    tick(300);
    check(windows.size() == 3, $sformatf("%0d windows, expected 3", windows.size()));
    for (int n = 0; n < 3; n++) expect_window(n, 1, n, starts[n], masks[n]);
  endtask

  // A write of the upper word of entry 12, in the active bank, is refused in the clock the scan reads that
  // entry. The low word staged before it must still be the one a later upper-word write takes.
  task automatic t_refused_write_at_scan_read();
    int starts[4] = '{100, 140, 180, 0};
    int masks[4] = '{8'h01, 8'h02, 8'h04, 0};
    bit found;
    bit err;
    logic [31:0] r;
    plan_setup(3, starts, masks);
    strobe(1);
    cfg_wr(14'(2 * 8), entry_low(300, 64));
    wait_scan_read(found);
    if (!found) return;
    cfg_begin(1'b1, 14'(2 * 12 + 1), entry_high(64, 8'h80));
    scan_read_held("refused entry write");
    cfg_end(err, r);
    check(err, "upper word write to the active bank at the scan read not refused");
    tick(300);
    check(windows.size() == 3, $sformatf("%0d windows, expected 3", windows.size()));
    for (int n = 0; n < 3; n++) expect_window(n, 1, n, starts[n], masks[n]);
    cfg_check(14'(2 * 12), entry_low(starts[0], 64));
    cfg_check(14'(2 * 12 + 1), entry_high(64, masks[0]));
    cfg_wr(14'(2 * 8 + 1), entry_high(64, 8'h40));
    cfg_check(14'(2 * 8), entry_low(300, 64));
    cfg_check(14'(2 * 8 + 1), entry_high(64, 8'h40));
  endtask

  task automatic t_swap_at_last_entry();
    int starts[4] = '{50, 1_000_000, 0, 0};
    int masks[4] = '{8'h01, 8'h02, 0, 0};
    int guard = 0;
    bit err;
    logic [31:0] r;
    plan_setup(2, starts, masks);
    strobe(1);
    write_entry(8, 60, 8'h10);
    cfg_wr(vreg(1, COUNT0), 32'd1);
    tick(100);
    check(windows.size() == 1, $sformatf("%0d windows before the second strobe, expected 1", windows.size()));

    // the head of superframe 1 is due at once after the next strobe
    strobe(2);
    while (!dut.u_btp_sva.issue_any) begin
      tick();
      if (++guard > 20) begin
        fail("last entry of superframe 1 not issued after the strobe");
        return;
      end
    end
    cfg_begin(1'b1, vreg(1, CTRL), 32'd1);
    #1;
    check(dut.u_btp_sva.cfg_reg_write && dut.u_btp_sva.issue_pick == 3'd1 &&
          dut.u_btp_sva.scan_index[1*11+:11] == 2,
          "swap request and last old entry: the requests missed their clock");
    tick();
    cfg_end(err, r);
    check(!err, "swap request refused");
    cfg_check(vreg(1, CTRL), 32'd1);
    tick(100);
    cfg_check(vreg(1, STATUS), 32'h7);
    strobe(3);
    tick(100);
    cfg_check(vreg(1, STATUS), 32'h0);
    check(windows.size() == 5, $sformatf("%0d windows, expected 5", windows.size()));
    expect_window(0, 1, 0, 50, 8'h01);
    expect_window(1, 1, 1, 1_000_000, 8'h02);
    expect_window(2, 2, 0, 50, 8'h01);
    expect_window(3, 2, 1, 1_000_000, 8'h02);
    expect_window(4, 3, 0, 60, 8'h10);
  endtask

  task automatic t_write_at_swap_strobe();
    int starts[4] = '{50, 0, 0, 0};
    int masks[4] = '{8'h01, 0, 0, 0};
    bit err;
    logic [31:0] r;
    plan_setup(1, starts, masks);
    strobe(1);
    write_entry(8, 70, 8'h20);
    cfg_wr(14'(2 * 8), entry_low(90, 64));
    cfg_wr(vreg(1, COUNT0), 32'd1);
    cfg_wr(vreg(1, CTRL), 32'd1);
    tick(100);

    // bank 0 is the shadow until the end of this clock and the active bank after it
    ddc_sf_pulse = 1'b1;
    ddc_sfn = 2'd2;
    cfg_begin(1'b1, 14'(2 * 8 + 1), entry_high(64, 8'h40));
    #1;
    check(dut.u_btp_sva.cfg_ram_write && dut.u_btp_sva.swap_req[1],
          "entry write and swap strobe: the requests missed their clock");
    tick();
    ddc_sf_pulse = 1'b0;
    cfg_end(err, r);
    check(!err, "shadow entry write in the strobe clock refused");
    tick(200);
    check(windows.size() == 2, $sformatf("%0d windows, expected 2", windows.size()));
    expect_window(0, 1, 0, 50, 8'h01);
    expect_window(1, 2, 0, 90, 8'h40);
  endtask

  task automatic status_check(input int v, input bit active);
    bit err;
    logic [31:0] r;
    cfg_begin(1'b0, vreg(v, STATUS), 32'd0);
    tick();
    cfg_end(err, r);
    check(!err && r[0] === active, $sformatf("PLAN_STATUS.ACTIVE of VNO %0d = %0d, expected %0d", v, r[0], active));
  endtask

  // A swap write aimed at a strobe, with its first cfg_btp_valid clock given by lag (0 is the strobe clock).
  task automatic strobe_with_swap(input int sfn, input logic [31:0] swap, input int lag);
    bit err;
    logic [31:0] r;
    ddc_sf_pulse = 1'b1;
    ddc_sfn = sfn[1:0];
    if (lag == 0) cfg_begin(1'b1, vreg(1, CTRL), swap);
    tick();
    ddc_sf_pulse = 1'b0;
    if (lag == 1) cfg_begin(1'b1, vreg(1, CTRL), swap);
    if (lag == 1) tick();
    cfg_end(err, r);
    check(!err, $sformatf("swap write %0d at strobe %0d refused", swap, sfn));
  endtask

  task automatic t_swap_at_strobe();
    int starts[4] = '{50, 0, 0, 0};
    int masks[4] = '{8'h01, 0, 0, 0};
    plan_setup(1, starts, masks);
    strobe(1);
    write_entry(8, 60, 8'h10);
    cfg_wr(vreg(1, COUNT0), 32'd1);
    tick(100);
    status_check(1, 1'b1);

    // request written in the strobe clock, seen by that strobe
    strobe_with_swap(2, 32'd1, 0);
    cfg_check(vreg(1, CTRL), 32'd0);
    status_check(1, 1'b0);
    tick(100);

    // withdrawal written in the strobe clock, also seen
    cfg_wr(vreg(1, CTRL), 32'd1);
    strobe_with_swap(3, 32'd0, 0);
    cfg_check(vreg(1, CTRL), 32'd0);
    status_check(1, 1'b0);
    tick(100);

    // request first presented in the clock after the strobe waits for the next one
    strobe_with_swap(4, 32'd1, 1);
    cfg_check(vreg(1, CTRL), 32'd1);
    status_check(1, 1'b0);
    tick(100);
    strobe(5);
    cfg_check(vreg(1, CTRL), 32'd0);
    status_check(1, 1'b1);
    tick(100);

    check(windows.size() == 5, $sformatf("%0d windows, expected 5", windows.size()));
    expect_window(0, 1, 0, 50, 8'h01);
    expect_window(1, 2, 0, 60, 8'h10);
    expect_window(2, 3, 0, 60, 8'h10);
    expect_window(3, 0, 0, 60, 8'h10);
    expect_window(4, 1, 0, 50, 8'h01);
  endtask

  // RUN
  string test_name;

  initial begin
    ddc_sf_pulse = 0;
    ddc_sfn = 0;
    cfg_car_en = 8'h04;
    cfg_car_cps = '0;
    cfg_car_cps[2*24+:24] = 24'd1 << 14;
    cfg_car_dueofs = '0;
    cfg_vno_en = '0;
    cfg_addr = 0;
    cfg_wdata = 0;
    cfg_write = 0;
    cfg_btp_valid = 0;

    test_name = case_name();
    reset_dut();
    case (test_name)
      "plan_write_at_scan_read": t_plan_write_at_scan_read();
      "plan_read_at_scan_read": t_plan_read_at_scan_read();
      "refused_write_at_scan_read": t_refused_write_at_scan_read();
      "swap_at_last_entry": t_swap_at_last_entry();
      "write_at_swap_strobe": t_write_at_swap_strobe();
      "swap_at_strobe": t_swap_at_strobe();
      default: fail($sformatf("unknown case '%s'", test_name));
    endcase
    $display("%0d checks", checks);
    end_case("tb_meet_btp", test_name);
  end

endmodule
