// Unit testbench of dbd_det, driven from the reference model's vector files.
`timescale 1ns / 1ps

module tb_det;

  `include "dbd_defs.vh"

  localparam CLK_HALF = 6.25;
  localparam CFG_TIMEOUT = 60;
  localparam LRE_CRED_DELAY = 40;
  localparam LRE_EST_DELAY = 100;
  localparam TRK_DELAY = 20;
  localparam WATCHDOG = 20_000_000;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic mf_valid = 1'b0;
  logic [2:0] mf_car = '0;
  logic [15:0] mf_i = '0;
  logic [15:0] mf_q = '0;
  logic [31:0] mf_count = '0;
  logic mf_sf = 1'b0;
  logic [1:0] mf_sfn = '0;
  logic btp_win_valid = 1'b0;
  logic [2:0] btp_win_car = '0;
  logic [2:0] btp_win_vno = '0;
  logic [10:0] btp_win_slot = '0;
  logic [23:0] btp_win_start = '0;
  logic [15:0] btp_win_len = '0;
  logic [7:0] btp_win_mcmask = '0;
  logic [1:0] btp_win_sfn = '0;
  logic ddc_sf_pulse = 1'b0;
  logic [1:0] ddc_sfn = '0;
  logic [47:0] ddc_sf_time = '0;
  logic [7:0] cfg_car_en = '0;
  logic [8*2-1:0] cfg_car_uwsel = '0;
  logic [8*7-1:0] cfg_car_l0 = '0;
  logic [8*5-1:0] cfg_car_win = '0;
  logic [8*11-1:0] cfg_car_rbase = '0;
  logic [8*12-1:0] cfg_car_rsize = '0;
  logic [8*8-1:0] cfg_car_loop = '0;
  logic [8*8-1:0] cfg_car_fdelay = '0;
  logic [15:0] cfg_det_eta = '0;
  logic lre_pre_cred = 1'b0;
  logic lre_est_valid = 1'b0;
  logic [2:0] lre_est_car = '0;
  logic [7:0] hdr_free = 8'hff;
  logic hdr_res_valid = 1'b0;
  logic [2:0] hdr_res_car = '0;
  logic hdr_res_pass = 1'b0;
  logic [16:0] hdr_res_mc = '0;
  logic sch_adm_valid = 1'b0;
  logic [2:0] sch_adm_car = '0;
  logic sch_adm_grant = 1'b0;
  logic trk_cred_valid = 1'b0;
  logic [2:0] trk_cred_car = '0;
  logic [13:0] cfg_addr = '0;
  logic [31:0] cfg_wdata = '0;
  logic cfg_write = 1'b0;
  logic cfg_valid = 1'b0;
  wire cfg_ready;
  wire [31:0] cfg_rdata;
  wire cfg_err;
  wire det_sym_valid;
  wire [2:0] det_sym_car;
  wire [1:0] det_sym_kind;
  wire det_sym_last;
  wire [15:0] det_sym_i;
  wire [15:0] det_sym_q;
  wire [1:0] det_sym_tag;
  wire det_bst_valid;
  wire [2:0] det_bst_car;
  wire [2:0] det_bst_vno;
  wire [10:0] det_bst_slot;
  wire [15:0] det_bst_len;
  wire [7:0] det_bst_mcmask;
  wire [6:0] det_bst_l0;
  wire [31:0] det_bst_timing;
  wire [1:0] det_bst_sfn;
  wire [47:0] det_bst_sftime;
  wire det_evt0_valid;
  wire [2:0] det_evt0_vno;
  wire [3:0] det_evt0_code;
  wire det_evt1_valid;
  wire [2:0] det_evt1_vno;
  wire [3:0] det_evt1_code;

  dbd_det dut (
      .*,
      .cfg_det_valid(cfg_valid),
      .det_cfg_ready(cfg_ready),
      .det_cfg_rdata(cfg_rdata),
      .det_cfg_err  (cfg_err)
  );

  always #(CLK_HALF) clk = !clk;

  // BOOKKEEPING
  int unsigned cycle = 0;
  int errors = 0;
  int sym_matched = 0;
  int bst_matched = 0;
  string vectors;

  // COUNT OFFSET
  // +count_offset=HEX is added to every mf_count, so a run can cross the 2^32 wrap. No expected
  // file carries a count or a position (timing is relative to p0, window starts to the marker),
  // so the vectors stay valid unchanged. The offset must keep the lane of every sample.
  bit [31:0] count_offset = '0;
  bit count_before_wrap = 0;
  bit count_after_wrap = 0;

  // A case with an L line must fill one carrier's Gardner loop to the bound of the det checker.
  bit loop_full = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", cycle, text);
  endtask

  function automatic int open_vec(input string name);
    int fd;
    fd = $fopen({vectors, "/", name}, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s/%s", vectors, name);
      $finish;
    end
    return fd;
  endfunction

  // A vector line must give all its fields; one that does not is an error, not a line of old values.
  task automatic need_fields(input int got, input int want, input string line);
    if (got != want) fail($sformatf("unreadable vector line (%0d of %0d fields): %s", got < 0 ? 0 : got, want, line));
  endtask

  // EXPECTED RESULTS
  typedef struct {int unsigned kind, last, i, q, tag;} sym_t;
  typedef struct {
    int unsigned vno, slot, len, mcmask, l0, timing, sfn;
    longint unsigned sftime;
  } bst_t;
  typedef struct {int unsigned pass, mc, grant, hdelay, adelay;} resp_t;

  sym_t exp_sym[8][$];
  bst_t exp_bst[8][$];
  resp_t resp[8][$];
  int exp_evt[2][8][16];
  int got_evt[2][8][16];

  task automatic load_expected();
    int fd;
    string line;
    int unsigned car, a, b, c, d, e, f, g;
    longint unsigned h;
    sym_t s;
    bst_t t;
    resp_t r;
    fd = open_vec("det_sym.txt");
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h %h %h %h %h", car, s.kind, s.last, s.i, s.q, s.tag) == 6)
        exp_sym[car].push_back(s);
      else fail({"unreadable symbol line: ", line});
    end
    $fclose(fd);
    fd = open_vec("det_bst.txt");
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h %h %h %h %h %h %h %h", car, a, b, c, d, e, f, g, h) == 9) begin
        t.vno = a;
        t.slot = b;
        t.len = c;
        t.mcmask = d;
        t.l0 = e;
        t.timing = f;
        t.sfn = g;
        t.sftime = h;
        exp_bst[car].push_back(t);
      end else begin
        fail({"unreadable burst line: ", line});
      end
    end
    $fclose(fd);
    fd = open_vec("det_evt.txt");
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h %h", a, b, c) == 3 && a < 2 && b < 8 && c < 16) exp_evt[a][b][c]++;
      else fail({"unreadable event line: ", line});
    end
    $fclose(fd);
    fd = open_vec("det_resp.txt");
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      if ($sscanf(line, "%h %h %h %h %h %h", car, r.pass, r.mc, r.grant, r.hdelay, r.adelay) == 6)
        resp[car].push_back(r);
      else fail({"unreadable response line: ", line});
    end
    $fclose(fd);
  endtask

  // SCHEDULED RESPONSES
  typedef enum int {
    R_PRE_CRED,
    R_EST,
    R_HDR,
    R_ADM,
    R_TRK
  } resp_kind_t;
  typedef struct {
    int unsigned at;
    resp_kind_t  kind;
    int unsigned car;
    int unsigned pass, mc, grant, adelay;
  } event_t;

  event_t pending[$];
  bit [7:0] bst_clear = '0;
  int trk_spent = 0;
  int trk_returned = 0;
  int trk_sent[8] = '{default: 0};
  int trk_kept[8] = '{default: 0};
  int trk_limit[8] = '{default: -1};  // credits returned before trk keeps them, -1 for no limit

  task automatic schedule(input int unsigned at, input resp_kind_t kind, input int unsigned car,
                          input int unsigned pass = 0, input int unsigned mc = 0,
                          input int unsigned grant = 0, input int unsigned adelay = 0);
    event_t ev;
    ev.at = at;
    ev.kind = kind;
    ev.car = car;
    ev.pass = pass;
    ev.mc = mc;
    ev.grant = grant;
    ev.adelay = adelay;
    pending.push_back(ev);
  endtask

  // OUTPUT MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      if (det_sym_valid) begin
        int   c;
        sym_t s;
        c = det_sym_car;
        if (exp_sym[c].size() == 0) begin
          fail($sformatf("unexpected symbol car %0d kind %0d", c, det_sym_kind));
        end else begin
          s = exp_sym[c].pop_front();
          if (det_sym_kind != s.kind || det_sym_last != s.last[0] || det_sym_i != s.i[15:0] || det_sym_q != s.q[15:0]
              || det_sym_tag != s.tag[1:0])
            fail($sformatf(
                 "car %0d symbol %0d %0d %h %h %0d, expected %0d %0d %h %h %0d",
                 c,
                 det_sym_kind,
                 det_sym_last,
                 det_sym_i,
                 det_sym_q,
                 det_sym_tag,
                 s.kind,
                 s.last,
                 s.i,
                 s.q,
                 s.tag
                 ));
          sym_matched++;
        end
        if (det_sym_kind == DBD_KIND_PRE && det_sym_last) begin
          schedule(cycle + LRE_CRED_DELAY, R_PRE_CRED, c);
          schedule(cycle + LRE_EST_DELAY, R_EST, c);
        end
        if (det_sym_kind != DBD_KIND_PRE) begin
          trk_spent++;
          if (trk_limit[c] >= 0 && trk_sent[c] >= trk_limit[c]) trk_kept[c]++;
          else schedule(cycle + TRK_DELAY, R_TRK, c);
          trk_sent[c]++;
        end
        if (det_sym_kind == DBD_KIND_HDR && det_sym_last) begin
          if (resp[c].size() == 0) begin
            fail($sformatf("car %0d: no header response left", c));
          end else begin
            resp_t r;
            r = resp[c].pop_front();
            schedule(cycle + r.hdelay, R_HDR, c, r.pass, r.mc, r.grant, r.adelay);
          end
        end
      end
      if (det_bst_valid) begin
        int   c;
        bst_t t;
        c = det_bst_car;
        if (!hdr_free[c]) fail($sformatf("burst context for busy carrier %0d", c));
        bst_clear[c] = 1'b1;
        if (exp_bst[c].size() == 0) begin
          fail($sformatf("unexpected burst context car %0d", c));
        end else begin
          t = exp_bst[c].pop_front();
          if (det_bst_vno != t.vno || det_bst_slot != t.slot || det_bst_len != t.len || det_bst_mcmask != t.mcmask
              || det_bst_l0 != t.l0 || det_bst_timing != t.timing || det_bst_sfn != t.sfn
              || det_bst_sftime != t.sftime)
            fail($sformatf(
                 "car %0d context vno %0d slot %0d timing %h sfn %0d time %h, expected %0d %0d %h %0d %h",
                 c,
                 det_bst_vno,
                 det_bst_slot,
                 det_bst_timing,
                 det_bst_sfn,
                 det_bst_sftime,
                 t.vno,
                 t.slot,
                 t.timing,
                 t.sfn,
                 t.sftime
                 ));
          bst_matched++;
        end
      end
      if (det_evt0_valid) got_evt[0][det_evt0_vno][det_evt0_code]++;
      if (det_evt1_valid) got_evt[1][det_evt1_vno][det_evt1_code]++;
    end
  end

  // RESPONDERS
  // Each port carries one pulse per clock, so responses due in the same clock go out one by one.
  always @(negedge clk) begin
    bit pre_done, est_done, hdr_done, adm_done, trk_done;
    lre_pre_cred = 1'b0;
    lre_est_valid = 1'b0;
    hdr_res_valid = 1'b0;
    sch_adm_valid = 1'b0;
    trk_cred_valid = 1'b0;
    hdr_free = hdr_free & ~bst_clear;
    bst_clear = '0;
    pre_done = 0;
    est_done = 0;
    hdr_done = 0;
    adm_done = 0;
    trk_done = 0;
    for (int k = 0; k < pending.size(); k++) begin
      event_t ev;
      bit used;
      ev   = pending[k];
      used = 0;
      if (ev.at > cycle) continue;
      case (ev.kind)
        R_PRE_CRED:
        if (!pre_done) begin
          lre_pre_cred = 1'b1;
          pre_done = 1;
          used = 1;
        end
        R_EST:
        if (!est_done) begin
          lre_est_valid = 1'b1;
          lre_est_car = ev.car[2:0];
          est_done = 1;
          used = 1;
        end
        R_HDR:
        if (!hdr_done) begin
          hdr_res_valid = 1'b1;
          hdr_res_car = ev.car[2:0];
          hdr_res_pass = ev.pass[0];
          hdr_res_mc = ev.mc[16:0];
          hdr_free[ev.car] = 1'b1;
          hdr_done = 1;
          used = 1;
          if (ev.pass[0]) schedule(cycle + ev.adelay, R_ADM, ev.car, 0, 0, ev.grant);
        end
        R_ADM:
        if (!adm_done) begin
          sch_adm_valid = 1'b1;
          sch_adm_car = ev.car[2:0];
          sch_adm_grant = ev.grant[0];
          adm_done = 1;
          used = 1;
        end
        default:
        if (!trk_done) begin
          trk_cred_valid = 1'b1;
          trk_cred_car = ev.car[2:0];
          trk_done = 1;
          trk_returned++;
          used = 1;
        end
      endcase
      if (used) begin
        pending.delete(k);
        k--;
      end
    end
  end

  `include "dbd_cfg_access.svh"

  // STIMULUS
  task automatic run_stimulus();
    int fd;
    string line;
    byte op;
    int unsigned a, b, c, d, e, f, g, h, k;
    longint unsigned t;
    bit [7:0] en_mask, en_value;  // K lines waiting for their sample or strobe line
    en_mask  = '0;
    en_value = '0;
    fd = open_vec("det_stim.txt");
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      op   = line[0];
      line = line.substr(2, line.len() - 1);
      if (en_mask != 0 && op != "K" && op != "M" && op != "S")
        fail({"a K line must be followed by a sample or strobe line: ", line});
      case (op)
        "K": begin
          need_fields($sscanf(line, "%h %h", a, b), 2, line);
          en_mask[a[2:0]]  = 1'b1;
          en_value[a[2:0]] = b[0];
        end
        "C": begin
          if ($sscanf(line, "%h %h %h %h %h %h %h %h %h", a, b, c, d, e, f, g, h, k) != 9) begin
            $fatal(1, "FAIL det: carrier line without its nine fields: %s", line);
          end
          @(negedge clk);
          cfg_car_en[a] = b[0];
          cfg_car_uwsel[a*2+:2] = c[1:0];
          cfg_car_l0[a*7+:7] = d[6:0];
          cfg_car_win[a*5+:5] = e[4:0];
          cfg_car_rbase[a*11+:11] = f[10:0];
          cfg_car_rsize[a*12+:12] = g[11:0];
          cfg_car_loop[a*8+:8] = h[7:0];
          cfg_car_fdelay[a*8+:8] = k[7:0];
        end
        "E": begin
          need_fields($sscanf(line, "%h", a), 1, line);
          @(negedge clk);
          cfg_det_eta = a[15:0];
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
          need_fields($sscanf(line, "%h %h", a, t), 2, line);
          @(negedge clk);
          cfg_car_en = (cfg_car_en & ~en_mask) | (en_value & en_mask);
          en_mask = '0;
          ddc_sf_pulse = 1'b1;
          ddc_sfn = a[1:0];
          ddc_sf_time = t[47:0];
          @(posedge clk);
          #1;
          ddc_sf_pulse = 1'b0;
        end
        "M": begin
          need_fields($sscanf(line, "%h %h %h %h %h %h", a, b, c, d, e, f), 6, line);
          @(negedge clk);
          cfg_car_en = (cfg_car_en & ~en_mask) | (en_value & en_mask);
          en_mask = '0;
          mf_valid = 1'b1;
          mf_car = a[2:0];
          mf_i = b[15:0];
          mf_q = c[15:0];
          mf_count = d + count_offset;
          mf_sf = e[0];
          mf_sfn = f[1:0];
          if ({1'b0, d} + {1'b0, count_offset} > 33'hffff_ffff) count_after_wrap = 1;
          else count_before_wrap = 1;
          @(posedge clk);
          #1;
          mf_valid = 1'b0;
          mf_sf = 1'b0;
        end
        "B": begin
          need_fields($sscanf(line, "%h %h %h %h %h %h %h", a, b, c, d, e, f, g), 7, line);
          @(negedge clk);
          btp_win_valid = 1'b1;
          btp_win_car = a[2:0];
          btp_win_vno = b[2:0];
          btp_win_slot = c[10:0];
          btp_win_start = d[23:0];
          btp_win_len = e[15:0];
          btp_win_mcmask = f[7:0];
          btp_win_sfn = g[1:0];
          @(posedge clk);
          #1;
          btp_win_valid = 1'b0;
        end
        "W": begin
          need_fields($sscanf(line, "%h", a), 1, line);
          repeat (a) @(posedge clk);
        end
        "L": loop_full = 1;
        "H": begin
          need_fields($sscanf(line, "%h %h", a, b), 2, line);
          trk_limit[a[2:0]] = b;
        end
        "U": begin
          need_fields($sscanf(line, "%h %h", a, b), 2, line);
          @(negedge clk);
          if (trk_kept[a[2:0]] != b)
            fail($sformatf("car %0d: %0d credits kept at the release, expected %0d", a, trk_kept[a[2:0]], b));
          repeat (trk_kept[a[2:0]]) schedule(cycle + TRK_DELAY, R_TRK, a);
          trk_kept[a[2:0]]  = 0;
          trk_limit[a[2:0]] = -1;
        end
        default: fail({"unknown stimulus line ", line});
      endcase
    end
    if (en_mask != 0) fail("a K line at the end of the stimulus");
    $fclose(fd);
  endtask

  // MAIN
  initial begin
    int missing;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = ".";
    if ($value$plusargs("count_offset=%h", count_offset)) begin
      $display("count offset %h", count_offset);
      if (count_offset[1:0] != 2'd0) fail("count offset must be a multiple of 4");
    end
    load_expected();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    run_stimulus();
    repeat (2000) @(negedge clk);
    for (int c = 0; c < 8; c++) begin
      if (exp_sym[c].size() != 0)
        fail($sformatf("car %0d: %0d symbols missing", c, exp_sym[c].size()));
      if (exp_bst[c].size() != 0)
        fail($sformatf("car %0d: %0d burst contexts missing", c, exp_bst[c].size()));
    end
    missing = 0;
    for (int p = 0; p < 2; p++)
    for (int v = 0; v < 8; v++)
    for (int k = 0; k < 16; k++)
    if (exp_evt[p][v][k] != got_evt[p][v][k]) begin
      fail($sformatf(
           "event port %0d vno %0d code %0d: %0d seen, %0d expected",
           p,
           v,
           k,
           got_evt[p][v][k],
           exp_evt[p][v][k]
           ));
      missing++;
    end
    if (pending.size() != 0) fail($sformatf("%0d responses still pending", pending.size()));
    for (int c = 0; c < 8; c++)
      if (resp[c].size() != 0) fail($sformatf("car %0d: %0d header responses never used", c, resp[c].size()));
    if (trk_spent != trk_returned) fail("trk credits not all returned");
    if (sym_matched == 0) fail("no symbol checked");
    $display("deepest Gardner loop %0d of %0d", dut.u_det_sva.loop_depth_max,
             dut.u_det_sva.LOOP_DEPTH);
    if (loop_full && dut.u_det_sva.loop_depth_max != dut.u_det_sva.LOOP_DEPTH)
      fail($sformatf(
           "deepest Gardner loop %0d, expected %0d",
           dut.u_det_sva.loop_depth_max,
           dut.u_det_sva.LOOP_DEPTH
           ));
    if (count_offset != 0 && !(count_before_wrap && count_after_wrap))
      fail("the offset counts do not cross 2^32 during the run");
    if (errors == 0)
      $display("PASS det: %0d symbols, %0d bursts matched", sym_matched, bst_matched);
    else
      $display(
          "FAIL det: %0d errors, %0d symbols, %0d bursts matched", errors, sym_matched, bst_matched
      );
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL det: watchdog expired at cycle %0d", cycle);
    $finish;
  end

endmodule
