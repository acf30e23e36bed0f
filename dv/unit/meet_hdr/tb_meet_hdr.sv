`timescale 1ns / 1ps

module tb_meet_hdr;

  `include "dbd_defs.vh"

  localparam int WATCHDOG = 40_000;
  localparam int FIRST_AIM = -4;  // write clocks tried, relative to the decision
  localparam int LAST_AIM = 2;
  localparam int CFG_TIMEOUT = 4;

  `include "dbd_bench_clock.svh"
  `include "dbd_meet_case.svh"

  int checks = 0;

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  // DUT SIGNALS
  logic lre_sym_valid = 1'b0;
  logic [2:0] lre_sym_car = '0;
  logic [1:0] lre_sym_kind = '0;
  logic lre_sym_last = 1'b0;
  logic [15:0] lre_sym_i = '0;
  logic [15:0] lre_sym_q = '0;
  logic lre_est_valid = 1'b0;
  logic [2:0] lre_est_car = '0;
  logic [23:0] lre_est_freq = '0;
  logic det_bst_valid = 1'b0;
  logic [2:0] det_bst_car = '0;
  logic [2:0] det_bst_vno = '0;
  logic [10:0] det_bst_slot = '0;
  logic [15:0] det_bst_len = '0;
  logic [7:0] det_bst_mcmask = '0;
  logic [6:0] det_bst_l0 = '0;
  logic [31:0] det_bst_timing = '0;
  logic [1:0] det_bst_sfn = '0;
  logic [47:0] det_bst_sftime = '0;
  logic [7:0] hdr_free;
  logic hdr_res_valid;
  logic [2:0] hdr_res_car;
  logic hdr_res_pass;
  logic [31:0] hdr_res_bits;
  logic [16:0] hdr_res_mc;
  logic hdr_evt_valid;
  logic [2:0] hdr_evt_vno;
  logic [3:0] hdr_evt_code;
  logic hdr_adm_valid;
  logic sch_adm_ready;
  logic [2:0] hdr_adm_car;
  logic [2:0] hdr_adm_vno;
  logic [10:0] hdr_adm_slot;
  logic [2:0] hdr_adm_modcod;
  logic [16:0] hdr_adm_mc;
  logic [15:0] hdr_code_pend;
  logic [32:0] hdr_adm_dir;
  logic [31:0] hdr_adm_timing;
  logic [1:0] hdr_adm_sfn;
  logic [47:0] hdr_adm_sftime;
  logic [23:0] hdr_adm_freq;
  logic [16*33-1:0] ldpc_dir = '0;
  logic [2:0] cfg_hdr_dmax = '0;
  logic [13:0] cfg_addr = '0;
  logic [31:0] cfg_wdata = '0;
  logic cfg_write = 1'b0;
  logic cfg_valid = 1'b0;
  logic cfg_ready;
  logic [31:0] cfg_rdata;
  logic cfg_err;

  dbd_hdr dut (
      .*,
      .cfg_hdr_valid(cfg_valid),
      .hdr_cfg_ready(cfg_ready),
      .hdr_cfg_rdata(cfg_rdata),
      .hdr_cfg_err  (cfg_err)
  );

  // VECTORS
  logic [63:0] bst[9];
  logic [23:0] freq;
  logic [2:0] modcod;
  logic [31:0] entry_old;
  logic [31:0] entry_new;
  logic [15:0] hdr_i[$];
  logic [15:0] hdr_q[$];
  logic [63:0] want[2][10];  // old, new: car pass bits mc dir timing sfn sftime freq

  task automatic load_vectors();
    int fd;
    string line;
    string vectors;
    logic [63:0] f[10];
    if (!$value$plusargs("vectors=%s", vectors)) vectors = ".";
    fd = $fopen({vectors, "/meet_hdr.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s/meet_hdr.txt", vectors);
      $finish;
    end
    while ($fgets(
        line, fd
    )) begin
      int n;
      if (line.len() < 2) continue;
      n = $sscanf(
          line.substr(
              2, line.len() - 1
          ),
          "%h %h %h %h %h %h %h %h %h",
          f[0],
          f[1],
          f[2],
          f[3],
          f[4],
          f[5],
          f[6],
          f[7],
          f[8]
      );
      case (line[0])
        "B": for (int k = 0; k < 9; k++) bst[k] = f[k];
        "F": freq = f[0][23:0];
        "D": cfg_hdr_dmax = f[0][2:0];
        "M": begin
          modcod = f[0][2:0];
          entry_old = f[1][31:0];
          entry_new = f[2][31:0];
        end
        "L": ldpc_dir[f[0][3:0]*33+:33] = f[1][32:0];
        "H": begin
          hdr_i.push_back(f[0][15:0]);
          hdr_q.push_back(f[1][15:0]);
        end
        "O", "N": begin
          check(n == 9, {"short expected line: ", line});
          for (int k = 0; k < 9; k++) want[line[0]=="N"][k] = f[k];
        end
        default: fail({"unknown vector line: ", line});
      endcase
    end
    $fclose(fd);
    check(hdr_i.size() == 32, $sformatf("%0d header symbols, expected 32", hdr_i.size()));
  endtask

  // CONFIGURATION BUS
  `include "dbd_cfg_access.svh"

  task automatic table_write(input logic [31:0] data);
    cfg_access(1'b1, modcod, data, 0, 0);
    checks += 2;
  endtask

  // BURST
  int decision_clock;
  int last_symbol_clock;

  // the header decision copies the entry in the clock it sets the code's pend bit
  logic [15:0] pend_last = '0;
  always @(posedge clk) begin
    if (rst_n && hdr_code_pend != '0 && pend_last == '0 && decision_clock < 0) decision_clock <= cycle;
    pend_last <= hdr_code_pend;
  end

  task automatic send_burst();
    while (!hdr_free[bst[0][2:0]]) tick();
    det_bst_valid = 1'b1;
    det_bst_car = bst[0][2:0];
    det_bst_vno = bst[1][2:0];
    det_bst_slot = bst[2][10:0];
    det_bst_len = bst[3][15:0];
    det_bst_mcmask = bst[4][7:0];
    det_bst_l0 = bst[5][6:0];
    det_bst_timing = bst[6][31:0];
    det_bst_sfn = bst[7][1:0];
    det_bst_sftime = bst[8][47:0];
    tick();
    det_bst_valid = 1'b0;
    lre_est_valid = 1'b1;
    lre_est_car   = bst[0][2:0];
    lre_est_freq  = freq;
    tick();
    lre_est_valid = 1'b0;
    for (int k = 0; k < 32; k++) begin
      lre_sym_valid = 1'b1;
      lre_sym_car = bst[0][2:0];
      lre_sym_kind = DBD_KIND_HDR;
      lre_sym_last = k == 31;
      lre_sym_i = hdr_i[k];
      lre_sym_q = hdr_q[k];
      if (k == 31) last_symbol_clock = cycle;
      tick();
    end
    lre_sym_valid = 1'b0;
    lre_sym_last  = 1'b0;
  endtask

  // A MODCOD write whose first cfg_hdr_valid clock is given, or -1 for none.
  task automatic run_burst(input int write_clock, output logic [16:0] mc_seen, output int decided);
    int guard = 0;
    int results_before = results;
    decision_clock = -1;
    fork
      send_burst();
      if (write_clock >= 0) begin
        while (cycle < write_clock) tick();
        check(cycle == write_clock, $sformatf("write aimed at clock %0d, started at %0d", write_clock, cycle));
        table_write(entry_new);
      end
    join
    while (results == results_before && guard < 2000) begin
      tick();
      guard++;
    end
    check(results != results_before, "no header result");
    if (results == results_before) return;
    mc_seen = result_mc;
    decided = decision_clock;
    check(decided >= 0, "no pend bit set by the passing header");
  endtask

  // RESULTS AND ADMISSIONS
  int copy_seen = -1;  // 0 old, 1 new, -1 neither
  int results = 0;
  logic [16:0] result_mc;

  function automatic int copy_of(input logic [16:0] mc);
    if (mc === want[0][3][16:0]) return 0;
    if (mc === want[1][3][16:0]) return 1;
    return -1;
  endfunction

  always @(posedge clk) begin
    int c;
    if (rst_n && hdr_res_valid) begin
      c = copy_of(hdr_res_mc);
      copy_seen = c;
      result_mc = hdr_res_mc;
      results++;
      check(c >= 0, $sformatf("result mc %05h is neither entry", hdr_res_mc));
      if (c >= 0)
        check({hdr_res_car, hdr_res_pass, hdr_res_bits} === {want[c][0][2:0], want[c][1][0], want[c][2][31:0]},
              $sformatf(
             "result %0h %0h %08h, expected %0h %0h %08h",
             hdr_res_car,
             hdr_res_pass,
             hdr_res_bits,
             want[c][0][2:0],
             want[c][1][0],
             want[c][2][31:0]
             ));
    end
    if (rst_n && hdr_evt_valid) fail($sformatf("drop event %0d for VNO %0d", hdr_evt_code, hdr_evt_vno));
    if (rst_n && hdr_adm_valid && sch_adm_ready) begin
      c = copy_of(hdr_adm_mc);
      check(c >= 0, $sformatf("admission mc %05h is neither entry", hdr_adm_mc));
      if (c >= 0) check(c == copy_seen, "admission and result carry different entries");
      if (c >= 0 && c == copy_seen)
        check({hdr_adm_car, hdr_adm_vno, hdr_adm_slot, hdr_adm_modcod, hdr_adm_dir, hdr_adm_timing, hdr_adm_sfn,
               hdr_adm_sftime, hdr_adm_freq} === {want[c][0][2:0], bst[1][2:0], bst[2][10:0], modcod,
                                                  want[c][4][32:0], want[c][5][31:0], want[c][6][1:0],
                                                  want[c][7][47:0], want[c][8][23:0]},
              "admission fields differ from the model");
    end
  end

  // admissions are taken a few clocks after they are offered
  int adm_wait = 0;
  always @(posedge clk) begin
    adm_wait <= hdr_adm_valid && !sch_adm_ready ? adm_wait + 1 : 0;
  end
  assign sch_adm_ready = hdr_adm_valid && adm_wait >= 3;

  // CASES
  // A write in the clock of the decision or later leaves the old entry in the copy, and a write whose
  // answer comes before the decision clock is in it. A write first presented one clock before the
  // decision may be carried out in either clock, so either copy is right for it.
  task automatic t_modcod_at_decision();
    int latency;
    int decided;
    int copy_at[int];
    logic [16:0] mc;
    table_write(entry_old);
    run_burst(-1, mc, decided);
    latency = decided - last_symbol_clock;
    check(copy_of(mc) == 0, "calibration burst did not use the old entry");
    $display("decision %0d clocks after the last header symbol", latency);
    tick(20);

    for (int aim = FIRST_AIM; aim <= LAST_AIM; aim++) begin
      int expected;
      int target;
      table_write(entry_old);
      tick(5);
      // the last header symbol goes 33 clocks after the burst starts
      target = cycle + 33 + latency + aim;
      check(target > cycle, "decision too early to aim a write before it");
      run_burst(target, mc, decided);
      check(decided == target - aim,
            $sformatf("aim %0d: decision in clock %0d, expected %0d", aim, decided, target - aim));
      copy_at[aim] = copy_of(mc);
      expected = aim >= 0 ? 0 : aim <= -2 ? 1 : copy_at[aim];
      $display("write %0d clocks from the decision: %s entry", aim, copy_at[aim] == 1 ? "new" : "old");
      check(copy_at[aim] == expected,
            $sformatf(
             "write %0d clocks from the decision: %s entry copied, expected the %s one",
             aim,
             copy_at[aim] == 1 ? "new" : "old",
             expected == 1 ? "new" : "old"
             ));
      tick(20);

      // the next decision takes the written entry
      run_burst(-1, mc, decided);
      check(copy_of(mc) == 1, $sformatf("aim %0d: the following header did not take the new entry", aim));
      tick(20);
    end
  endtask

  // RUN
  string test_name;

  initial begin
    load_vectors();
    test_name = case_name();
    reset_dut();
    case (test_name)
      "modcod_at_decision": t_modcod_at_decision();
      default: fail($sformatf("unknown case '%s'", test_name));
    endcase
    check(checks > 0, "no check ran");
    $display("%0d checks", checks);
    end_case("tb_meet_hdr", test_name);
  end

endmodule
