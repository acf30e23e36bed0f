// Unit testbench of dbd_btp, driven from the reference model's vector files.
`timescale 1ns / 1ps

module tb_btp;

  localparam CLK_HALF = 6.25;
  localparam CFG_TIMEOUT = 60;
  localparam LATE_LIMIT = 16;
  localparam WATCHDOG = 5_000_000;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ddc_sf_pulse = 1'b0;
  logic [1:0] ddc_sfn = '0;
  logic [7:0] cfg_car_en = '0;
  logic [8*24-1:0] cfg_car_cps = '0;
  logic [8*24-1:0] cfg_car_dueofs = '0;
  logic [7:0] cfg_vno_en = '0;
  logic [13:0] cfg_addr = '0;
  logic [31:0] cfg_wdata = '0;
  logic cfg_write = 1'b0;
  logic cfg_valid = 1'b0;
  wire cfg_ready;
  wire [31:0] cfg_rdata;
  wire cfg_err;
  wire btp_win_valid;
  wire [2:0] btp_win_car;
  wire [2:0] btp_win_vno;
  wire [10:0] btp_win_slot;
  wire [23:0] btp_win_start;
  wire [15:0] btp_win_len;
  wire [7:0] btp_win_mcmask;
  wire [1:0] btp_win_sfn;
  wire btp_ooo_valid;
  wire [2:0] btp_ooo_vno;

  dbd_btp dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ddc_sf_pulse  (ddc_sf_pulse),
      .ddc_sfn       (ddc_sfn),
      .cfg_car_en    (cfg_car_en),
      .cfg_car_cps   (cfg_car_cps),
      .cfg_car_dueofs(cfg_car_dueofs),
      .cfg_vno_en    (cfg_vno_en),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_write     (cfg_write),
      .cfg_btp_valid (cfg_valid),
      .btp_cfg_ready (cfg_ready),
      .btp_cfg_rdata (cfg_rdata),
      .btp_cfg_err   (cfg_err),
      .btp_win_valid (btp_win_valid),
      .btp_win_car   (btp_win_car),
      .btp_win_vno   (btp_win_vno),
      .btp_win_slot  (btp_win_slot),
      .btp_win_start (btp_win_start),
      .btp_win_len   (btp_win_len),
      .btp_win_mcmask(btp_win_mcmask),
      .btp_win_sfn   (btp_win_sfn),
      .btp_ooo_valid (btp_ooo_valid),
      .btp_ooo_vno   (btp_ooo_vno)
  );

  always #(CLK_HALF) clk = !clk;

  // BOOKKEEPING
  int unsigned cycle = 0;
  int errors = 0;
  int matched = 0;
  string vectors;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, text);
  endtask

  // A vector line must give all its fields; one that does not is an error, not a line of old values.
  task automatic need_fields(input int got, input int want, input string line);
    if (got != want) fail($sformatf("unreadable vector line (%0d of %0d fields): %s", got < 0 ? 0 : got, want, line));
  endtask

  // EXPECTED WINDOWS
  typedef struct {
    int unsigned car, slot, start, len, mcmask, sfn, ooo;
    longint due;
  } window_t;

  window_t expected[8][$];
  longint strobe_at[4];
  int strobe_seq[4];
  int strobe_count = 0;
  longint last_issue[8];

  task automatic load_expected();
    int fd;
    string line;
    int unsigned vno, car, slot, start, len, mcmask, sfn, ooo;
    longint unsigned due;
    window_t w;
    fd = $fopen({vectors, "/btp_win.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s/btp_win.txt", vectors);
      $finish;
    end
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(
              line, "%h %h %h %h %h %h %h %h %h", vno, car, slot, start, len, mcmask, sfn, ooo, due
          ) != 9) begin
        // a window line that does not read would drop the window from the expected list
        fail({"unreadable window line: ", line});
        continue;
      end
      w.car = car;
      w.slot = slot;
      w.start = start;
      w.len = len;
      w.mcmask = mcmask;
      w.sfn = sfn;
      w.ooo = ooo;
      w.due = (due[35]) ? longint'(due) - (longint'(1) << 36) : longint'(due);
      expected[vno].push_back(w);
    end
    $fclose(fd);
  endtask

  // WINDOW MONITOR
  always @(posedge clk) begin
    if (rst_n && btp_win_valid) begin
      window_t w;
      longint t_s;
      int v;
      v = btp_win_vno;
      if (expected[v].size() == 0) begin
        fail($sformatf("unexpected window vno %0d slot %0d", v, btp_win_slot));
      end else begin
        w = expected[v].pop_front();
        if (btp_win_car != w.car || btp_win_slot != w.slot || btp_win_start != w.start || btp_win_len != w.len
            || btp_win_mcmask != w.mcmask || btp_win_sfn != w.sfn)
          fail($sformatf(
               "vno %0d window car %0d slot %0d start %h len %h mask %h sfn %0d, expected %0d %0d %h %h %h %0d",
               v,
               btp_win_car,
               btp_win_slot,
               btp_win_start,
               btp_win_len,
               btp_win_mcmask,
               btp_win_sfn,
               w.car,
               w.slot,
               w.start,
               w.len,
               w.mcmask,
               w.sfn
               ));
        if (btp_ooo_valid != w.ooo[0] || (btp_ooo_valid && btp_ooo_vno != v[2:0]))
          fail($sformatf(
               "vno %0d slot %0d out-of-order pulse %0d, expected %0d",
               v,
               w.slot,
               btp_ooo_valid,
               w.ooo
               ));
        // issue time, only while no later strobe has been seen
        if (strobe_seq[w.sfn] == strobe_count) begin
          t_s = strobe_at[w.sfn];
          if (longint'(cycle) < t_s + ((w.due > 1) ? w.due : 1) + 1)
            fail($sformatf(
                 "vno %0d slot %0d early at %0d, strobe %0d due %0d", v, w.slot, cycle, t_s, w.due
                 ));
          if (w.due >= LATE_LIMIT && last_issue[v] + 8 <= t_s + w.due
              && longint'(cycle) > t_s + w.due + LATE_LIMIT)
            fail($sformatf(
                 "vno %0d slot %0d late at %0d, strobe %0d due %0d", v, w.slot, cycle, t_s, w.due));
        end
        matched++;
      end
      last_issue[v] = cycle;
    end else if (rst_n && btp_ooo_valid) begin
      fail("out-of-order pulse without a window");
    end
  end

  `include "dbd_cfg_access.svh"

  // STIMULUS
  task automatic run_stimulus();
    int fd;
    string line;
    byte op;
    int unsigned a, b, c, d;
    fd = $fopen({vectors, "/btp_stim.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s/btp_stim.txt", vectors);
      $finish;
    end
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      op   = line[0];
      line = line.substr(2, line.len() - 1);
      case (op)
        "C": begin
          need_fields($sscanf(line, "%h %h %h %h", a, b, c, d), 4, line);
          @(negedge clk);
          cfg_car_en[a] = b[0];
          cfg_car_cps[a*24+:24] = c[23:0];
          cfg_car_dueofs[a*24+:24] = d[23:0];
        end
        "V": begin
          need_fields($sscanf(line, "%h", a), 1, line);
          @(negedge clk);
          cfg_vno_en = a[7:0];
        end
        "T": begin
          need_fields($sscanf(line, "%h %h %h", a, b, c), 3, line);
          cfg_access(1'b1, a, b, 0, c);
        end
        "R": begin
          need_fields($sscanf(line, "%h %h %h", a, b, c), 3, line);
          cfg_access(1'b0, a, 0, b, c);
        end
        "S": begin
          need_fields($sscanf(line, "%h", a), 1, line);
          @(negedge clk);
          ddc_sf_pulse = 1'b1;
          ddc_sfn = a[1:0];
          strobe_count++;
          strobe_seq[a[1:0]] = strobe_count;
          strobe_at[a[1:0]]  = cycle;
          @(negedge clk);
          ddc_sf_pulse = 1'b0;
          continue;
        end
        "W": begin
          need_fields($sscanf(line, "%h", a), 1, line);
          @(negedge clk);
          repeat (a) @(negedge clk);
          continue;
        end
        default: fail({"unknown stimulus line ", line});
      endcase
    end
    $fclose(fd);
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) vectors = ".";
    foreach (last_issue[v]) last_issue[v] = -1000;
    load_expected();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    run_stimulus();
    repeat (100) @(negedge clk);
    for (int v = 0; v < 8; v++) begin
      if (expected[v].size() != 0)
        fail($sformatf("vno %0d: %0d windows never issued", v, expected[v].size()));
    end
    if (matched == 0) fail("no window checked");
    if (errors == 0) $display("PASS btp: %0d windows matched", matched);
    else $display("FAIL btp: %0d errors, %0d windows matched", errors, matched);
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL btp: watchdog expired at cycle %0d", cycle);
    $finish;
  end

endmodule
