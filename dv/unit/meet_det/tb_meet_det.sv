`timescale 1ns / 1ps

module tb_meet_det;

  `include "dbd_defs.vh"

  localparam int WATCHDOG = 20_000;

  `include "dbd_bench_clock.svh"
  `include "dbd_meet_case.svh"

  // DUT SIGNALS
  logic mf_valid;
  logic [2:0] mf_car;
  logic [15:0] mf_i, mf_q;
  logic [31:0] mf_count;
  logic mf_sf;
  logic [1:0] mf_sfn;
  logic btp_win_valid;
  logic [2:0] btp_win_car, btp_win_vno;
  logic [10:0] btp_win_slot;
  logic [23:0] btp_win_start;
  logic [15:0] btp_win_len;
  logic [7:0] btp_win_mcmask;
  logic [1:0] btp_win_sfn;
  logic ddc_sf_pulse;
  logic [1:0] ddc_sfn;
  logic [47:0] ddc_sf_time;
  logic [7:0] cfg_car_en;
  logic [8*2-1:0] cfg_car_uwsel;
  logic [8*7-1:0] cfg_car_l0;
  logic [8*5-1:0] cfg_car_win;
  logic [8*8-1:0] cfg_car_fdelay;
  logic [8*11-1:0] cfg_car_rbase;
  logic [8*12-1:0] cfg_car_rsize;
  logic [8*8-1:0] cfg_car_loop;
  logic [15:0] cfg_det_eta;
  logic lre_pre_cred;
  logic lre_est_valid;
  logic [2:0] lre_est_car;
  logic [7:0] hdr_free;
  logic hdr_res_valid;
  logic [2:0] hdr_res_car;
  logic hdr_res_pass;
  logic [16:0] hdr_res_mc;
  logic sch_adm_valid;
  logic [2:0] sch_adm_car;
  logic sch_adm_grant;
  logic trk_cred_valid;
  logic [2:0] trk_cred_car;
  logic [13:0] cfg_addr;
  logic [31:0] cfg_wdata;
  logic cfg_write;
  logic cfg_det_valid;
  logic det_cfg_ready;
  logic [31:0] det_cfg_rdata;
  logic det_cfg_err;
  logic det_sym_valid;
  logic [2:0] det_sym_car;
  logic [1:0] det_sym_kind;
  logic det_sym_last;
  logic [15:0] det_sym_i, det_sym_q;
  logic [1:0] det_sym_tag;
  logic det_bst_valid;
  logic [2:0] det_bst_car, det_bst_vno;
  logic [10:0] det_bst_slot;
  logic [15:0] det_bst_len;
  logic [7:0] det_bst_mcmask;
  logic [6:0] det_bst_l0;
  logic [31:0] det_bst_timing;
  logic [1:0] det_bst_sfn;
  logic [47:0] det_bst_sftime;
  logic det_evt0_valid;
  logic [2:0] det_evt0_vno;
  logic [3:0] det_evt0_code;
  logic det_evt1_valid;
  logic [2:0] det_evt1_vno;
  logic [3:0] det_evt1_code;

  dbd_det dut (.*);

  // EVENTS SEEN
  int evt_count[8][16];
  int bursts = 0;
  int symbols = 0;

  always @(posedge clk) begin
    if (rst_n && det_evt0_valid) evt_count[det_evt0_vno][det_evt0_code]++;
    if (rst_n && det_evt1_valid) evt_count[det_evt1_vno][det_evt1_code]++;
    if (rst_n && det_bst_valid) bursts++;
    if (rst_n && det_sym_valid) symbols++;
  end

  // SAMPLE SOURCE
  // While feed_on is set, carrier 2 gets a zero sample every other clock, counted from 1, with the
  // marker of superframe 1 on the first.
  bit feed_on = 1'b0;
  int feed_next = 1;

  always @(posedge clk) begin
    #1;
    mf_valid = 1'b0;
    mf_sf = 1'b0;
    if (feed_on && cycle % 2 == 0) begin
      mf_valid = 1'b1;
      mf_car = 3'd2;
      mf_i = '0;
      mf_q = '0;
      mf_count = feed_next;
      mf_sf = (feed_next == 1);
      mf_sfn = 2'd1;
      feed_next++;
    end
  end

  task automatic window(input int car, input int vno, input int slot);
    btp_win_valid = 1'b1;
    btp_win_car = car[2:0];
    btp_win_vno = vno[2:0];
    btp_win_slot = slot[10:0];
    btp_win_start = 24'd200;
    btp_win_len = 16'd600;
    btp_win_mcmask = 8'hFF;
    btp_win_sfn = 2'd1;
  endtask

  // CASES
  // A CAR_CTRL write whose access clock is the window's clock reaches the port in the next clock.
  task automatic t_car_disable_at_window();
    window(2, 6, 3);
    #1;
    if (!cfg_car_en[2]) fail("carrier not enabled in the window's clock");
    tick();
    btp_win_valid = 1'b0;
    cfg_car_en[2] = 1'b0;
    tick(400);
    for (int code = 0; code < 16; code++) begin
      int want;
      want = (code == DBD_EVT_CAR_DISABLED) ? 1 : 0;
      if (code == DBD_EVT_WINDOW && evt_count[6][code] <= 1) continue;
      if (evt_count[6][code] != want)
        fail($sformatf("VNO 6 event %0d counted %0d times, expected %0d", code, evt_count[6][code], want));
    end
    if (bursts != 0 || symbols != 0) fail("a window of a disabled carrier produced a burst");
  endtask

  task automatic t_car_enable_at_window();
    cfg_car_en[2] = 1'b0;
    tick(4);
    window(2, 6, 3);
    #1;
    if (cfg_car_en[2]) fail("carrier enabled in the window's clock");
    tick();
    btp_win_valid = 1'b0;
    cfg_car_en[2] = 1'b1;
    tick(400);
    for (int code = 0; code < 16; code++) begin
      int want;
      want = (code == DBD_EVT_CAR_DISABLED) ? 1 : 0;
      if (evt_count[6][code] != want)
        fail($sformatf("VNO 6 event %0d counted %0d times, expected %0d", code, evt_count[6][code], want));
    end
    if (bursts != 0 || symbols != 0) fail("a window that arrived before the enable produced a burst");
  endtask

  // A refill is picked in the clock before its request first shows at the sample buffer, so the
  // bench lowers the enable in that first request clock, as a CAR_CTRL write whose access clock
  // is the pick would. With the threshold at 0 every hypothesis is a candidate, so a window of
  // zero samples is detected and its burst is in Collect when the carrier's refills run.
  task automatic t_car_disable_at_refill_pick();
    int guard = 0;
    bit held = 1'b0;
    logic [29:0] aimed_word;
    cfg_det_eta = '0;
    feed_on = 1'b1;
    window(2, 6, 3);
    tick();
    btp_win_valid = 1'b0;

    // first refill of carrier 2 that starts in a clock without a buffer write
    while (1) begin
      tick();
      if (dut.u_det_sva.fill_req && dut.u_det_sva.fill_car == 3'd2 && !dut.u_det_sva.wr_busy &&
          !held)
        break;
      held = dut.u_det_sva.fill_req && dut.u_det_sva.wr_busy;
      if (++guard > 4000) begin
        fail("no refill of carrier 2");
        return;
      end
    end
    if (evt_count[6][DBD_EVT_DETECT] != 1) fail("the refill is not for a detected burst");
    if (bursts != 0) fail("the burst was past Collect at the refill");
    cfg_car_en[2] = 1'b0;
    feed_on = 1'b0;
    aimed_word = dut.u_det_sva.fill_word;
    // the buffer checks the refill in this clock and answers in the next
    tick();
    if (!dut.u_det_sva.fill_ovr || dut.u_det_sva.fill_gnt)
      fail($sformatf("refill of word %0h picked in the clock of the disable was not answered as overwritten",
                     aimed_word));
    tick(400);
    for (int code = 0; code < 16; code++) begin
      int want;
      want = (code == DBD_EVT_WINDOW || code == DBD_EVT_DETECT || code == DBD_EVT_CAR_DISABLED) ? 1 : 0;
      if (evt_count[6][code] != want)
        fail($sformatf("VNO 6 event %0d counted %0d times, expected %0d", code, evt_count[6][code], want));
    end
    if (bursts != 0 || symbols != 0) fail("the burst was sent after the disable");

    // the next epoch runs a burst up to its preamble
    cfg_car_en[2] = 1'b1;
    feed_next = 1;
    feed_on = 1'b1;
    tick(4);
    window(2, 6, 4);
    tick();
    btp_win_valid = 1'b0;
    guard = 0;
    while (bursts == 0) begin
      tick();
      if (++guard > 4000) begin
        fail("no burst after the enable");
        return;
      end
    end
    tick(100);
    feed_on = 1'b0;
    if (evt_count[6][DBD_EVT_DETECT] != 2) fail("the window after the enable was not detected");
    if (bursts != 1 || symbols != 32) fail($sformatf("after the enable %0d bursts and %0d symbols, expected 1 and the 32 PRE",
                                                     bursts, symbols));
    if (evt_count[6][DBD_EVT_CAR_DISABLED] != 1 || evt_count[6][DBD_EVT_OVERRUN] != 0)
      fail("the burst after the enable was dropped");
  endtask

  // RUN
  string test_name;

  initial begin
    mf_valid = 0;
    mf_car = 0;
    mf_i = 0;
    mf_q = 0;
    mf_count = 0;
    mf_sf = 0;
    mf_sfn = 0;
    btp_win_valid = 0;
    {btp_win_car, btp_win_vno, btp_win_slot, btp_win_start, btp_win_len} = '0;
    {btp_win_mcmask, btp_win_sfn} = '0;
    ddc_sf_pulse = 0;
    ddc_sfn = 0;
    ddc_sf_time = 0;
    cfg_car_en = 8'h04;
    cfg_car_uwsel = '0;
    cfg_car_l0 = {8{7'd32}};
    cfg_car_win = {8{5'd4}};
    cfg_car_fdelay = {8{8'd0}};
    cfg_car_rbase = '0;
    cfg_car_rbase[2*11+:11] = 11'd256;
    cfg_car_rsize = {8{12'd256}};
    cfg_car_loop = {8{8'h86}};
    cfg_det_eta = 16'h2000;
    lre_pre_cred = 0;
    lre_est_valid = 0;
    lre_est_car = 0;
    hdr_free = 8'hFF;
    hdr_res_valid = 0;
    hdr_res_car = 0;
    hdr_res_pass = 0;
    hdr_res_mc = 0;
    sch_adm_valid = 0;
    sch_adm_car = 0;
    sch_adm_grant = 0;
    trk_cred_valid = 0;
    trk_cred_car = 0;
    cfg_addr = 0;
    cfg_wdata = 0;
    cfg_write = 0;
    cfg_det_valid = 0;

    test_name = case_name();
    reset_dut();
    case (test_name)
      "car_disable_at_window": t_car_disable_at_window();
      "car_enable_at_window": t_car_enable_at_window();
      "car_disable_at_refill_pick": t_car_disable_at_refill_pick();
      default: fail($sformatf("unknown case '%s'", test_name));
    endcase
    end_case("tb_meet_det", test_name);
  end

endmodule
