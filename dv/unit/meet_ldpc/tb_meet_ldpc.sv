`timescale 1ns / 1ps

module tb_meet_ldpc;

  `include "dbd_defs.vh"

  localparam int WATCHDOG = 20_000;
  localparam int CODE = 2;
  localparam int BASE = 100;
  localparam int EDGES = 20;
  localparam int ROW = BASE + 5;
  localparam int SWEEP = 6;  // event clocks from the first valid clock of the write
  localparam int CFG_TIMEOUT = 65;

  `include "dbd_bench_clock.svh"
  `include "dbd_meet_case.svh"

  int checks = 0;

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  // DUT SIGNALS
  logic [DBD_CFG_AW-1:0] cfg_addr = '0;
  logic [31:0] cfg_wdata = '0;
  logic cfg_write = 1'b0;
  logic cfg_valid = 1'b0;
  logic cfg_ready;
  logic [31:0] cfg_rdata;
  logic cfg_err;
  logic [DBD_NCODE*DBD_DIR_W-1:0] ldpc_dir;
  logic hdr_adm_valid = 1'b0;
  logic sch_adm_ready = 1'b0;
  logic [DBD_MC_W-1:0] hdr_adm_mc = '0;
  logic [DBD_NCODE-1:0] hdr_code_pend = '0;
  logic sch_code_rel_valid = 1'b0;
  logic [DBD_CODE_W-1:0] sch_code_rel_id = '0;
  logic ldpc_dec_ready;
  logic ldpc_rd_req;
  logic [DBD_CW_WORD_W-1:0] ldpc_rd_word;
  logic ldpc_wr_req;
  logic [DBD_CW_WORD_W-1:0] ldpc_wr_word;
  logic [DBD_WORD_W-1:0] ldpc_wr_data;
  logic ldpc_done_valid;
  logic [DBD_DESC_W-1:0] ldpc_done_desc;
  logic [DBD_ITER_W-1:0] ldpc_done_iters;
  logic [DBD_DCLK_W-1:0] ldpc_done_clocks;
  logic ldpc_done_synd_ok;
  logic ldpc_done_crc_ok;

  // no decode runs, so the matrix port belongs to the configuration bus
  dbd_ldpc dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_addr          (cfg_addr),
      .cfg_wdata         (cfg_wdata),
      .cfg_write         (cfg_write),
      .cfg_ldpc_valid    (cfg_valid),
      .ldpc_cfg_ready    (cfg_ready),
      .ldpc_cfg_rdata    (cfg_rdata),
      .ldpc_cfg_err      (cfg_err),
      .ldpc_dir          (ldpc_dir),
      .hdr_adm_valid     (hdr_adm_valid),
      .sch_adm_ready     (sch_adm_ready),
      .hdr_adm_mc        (hdr_adm_mc),
      .hdr_code_pend     (hdr_code_pend),
      .sch_code_rel_valid(sch_code_rel_valid),
      .sch_code_rel_id   (sch_code_rel_id),
      .sch_dec_valid     (1'b0),
      .ldpc_dec_ready    (ldpc_dec_ready),
      .sch_dec_desc      ('0),
      .sch_dec_dir       ('0),
      .sch_dec_icap      ('0),
      .ldpc_rd_req       (ldpc_rd_req),
      .sch_ldpc_rgnt     (1'b0),
      .ldpc_rd_word      (ldpc_rd_word),
      .sch_ldpc_rvalid   (1'b0),
      .sch_ldpc_rdata    ('0),
      .ldpc_wr_req       (ldpc_wr_req),
      .sch_ldpc_wgnt     (1'b0),
      .ldpc_wr_word      (ldpc_wr_word),
      .ldpc_wr_data      (ldpc_wr_data),
      .ldpc_done_valid   (ldpc_done_valid),
      .ldpc_done_desc    (ldpc_done_desc),
      .ldpc_done_iters   (ldpc_done_iters),
      .ldpc_done_clocks  (ldpc_done_clocks),
      .ldpc_done_synd_ok (ldpc_done_synd_ok),
      .ldpc_done_crc_ok  (ldpc_done_crc_ok)
  );

  // CONFIGURATION BUS
  `include "dbd_cfg_access.svh"

  function automatic int dir_word(input int e, input int w);
    return 32'h1000 + 4 * e + w;
  endfunction

  // Each access is followed by one idle clock, so every one starts with a rising valid.
  task automatic cfg_wr(input int addr, input logic [31:0] data, input bit exp_err = 0);
    cfg_access(1'b1, addr, data, 0, exp_err);
    checks += 2;
    tick();
  endtask

  task automatic cfg_check(input int addr, input logic [31:0] exp);
    cfg_access(1'b0, addr, 0, exp, 0);
    checks += 3;
    tick();
  endtask

  task automatic use_check(input int exp, input string when);
    int errors_before = errors;
    cfg_check(dir_word(CODE, 3), exp);
    if (errors != errors_before) $display("DIR_USE read %s", when);
  endtask

  function automatic logic [11:0] dir_base();
    return ldpc_dir[CODE*DBD_DIR_W+DBD_DIR_BASE_LSB+:12];
  endfunction

  // EVENTS
  task automatic admit_begin();
    hdr_adm_valid = 1'b1;
    sch_adm_ready = 1'b1;
    hdr_adm_mc = '0;
    hdr_adm_mc[DBD_MC_CODE_LSB+:DBD_CODE_W] = CODE[DBD_CODE_W-1:0];
    hdr_adm_mc[DBD_MC_VALID_BIT] = 1'b1;
  endtask

  task automatic admit_end();
    hdr_adm_valid = 1'b0;
    sch_adm_ready = 1'b0;
  endtask

  task automatic release_code();
    sch_code_rel_valid = 1'b1;
    sch_code_rel_id = CODE[DBD_CODE_W-1:0];
    tick();
    sch_code_rel_valid = 1'b0;
  endtask

  logic [31:0] row_now;  // contents of ROW

  task automatic load_code();
    for (int a = BASE; a < BASE + EDGES; a++) cfg_wr(a, 32'h8000 | (a & 12'hFFF));
    row_now = 32'h8000 | ROW;
    cfg_wr(dir_word(CODE, 0), BASE);
    cfg_wr(dir_word(CODE, 2), EDGES);
    cfg_wr(dir_word(CODE, 1), 4 | (24 << 8) | (12 << 16));
    check(dir_base() === BASE, $sformatf("ldpc_dir base %0d after loading, expected %0d", dir_base(), BASE));
    use_check(0, "after loading");
  endtask

  // One write of addr, and one event (0 admission, 1 passing header) in clock first + lag, where first is
  // the first cfg_ldpc_valid clock of the write.
  task automatic meet(input bit header, input int addr, input logic [31:0] data, input int lag, output bit err,
                      output int first, output int answer, output logic [11:0] base_seen);
    bit answered = 1'b0;
    cfg_addr = addr[DBD_CFG_AW-1:0];
    cfg_wdata = data;
    cfg_write = 1'b1;
    cfg_valid = 1'b1;
    first = cycle;
    answer = -1;
    for (int j = 0; j <= SWEEP + 2; j++) begin
      if (j == lag) begin
        base_seen = dir_base();
        if (header) hdr_code_pend[CODE] = 1'b1;
        else admit_begin();
      end
      if (!answered && cfg_valid && cfg_ready) begin
        answered = 1'b1;
        answer = cycle;
        err = cfg_err;
      end
      tick();
      if (j == lag && !header) admit_end();
      if (answered && cycle == answer + 1) begin
        cfg_valid = 1'b0;
        cfg_write = 1'b0;
      end
    end
    check(answered, $sformatf("write %04h not answered", addr));
    tick(2);
  endtask

  task automatic event_end(input bit header);
    if (header) begin
      use_check(0, "with the header waiting");
      hdr_code_pend[CODE] = 1'b0;
      tick();
    end else begin
      use_check(1, "after the admission");
      release_code();
    end
    use_check(0, "after the event ends");
  endtask

  // The event holds the code from its own clock, so a write carried out in that clock or later is refused.
  // Where the write was taken, the directory copy seen in the event clock must already be the new one, or
  // the burst would carry the old entry while the new one is in force.
  task automatic sweep_directory(input bit header);
    bit refused[SWEEP];
    for (int lag = 0; lag < SWEEP; lag++) begin
      bit err;
      int first;
      int answer;
      logic [11:0] seen;
      logic [11:0] previous = dir_base();
      logic [11:0] value = 12'(BASE + 8 * (lag + 1) + (header ? 64 : 0));
      logic [11:0] expected;
      meet(header, dir_word(CODE, 0), value, lag, err, first, answer, seen);
      refused[lag] = err;
      expected = err ? previous : value;
      cfg_check(dir_word(CODE, 0), expected);
      check(dir_base() === expected,
            $sformatf("lag %0d: DIR_BASE write %s, ldpc_dir base %0d, expected %0d", lag, err ? "refused" : "taken",
                      dir_base(), expected));
      if (!err)
        check(seen === value,
              $sformatf(
               "lag %0d: write taken although the %s in clock %0d saw the old base %0d (write from clock %0d, answer %0d)",
               lag,
               header ? "header" : "admission",
               first + lag,
               seen,
               first,
               answer
               ));
      $display("directory, %s %0d clocks after the write: %s, answer after %0d clocks",
               header ? "header" : "admission", lag, err ? "refused" : "taken", answer - first);
      event_end(header);
    end
    check(refused[0], "a directory write in the clock of the event was taken");
    check(!refused[SWEEP-1], "a directory write long before the event was refused");
    for (int lag = 1; lag < SWEEP; lag++)
      check(!(refused[lag] && !refused[lag-1]), $sformatf("refused at lag %0d after taken at lag %0d", lag, lag - 1));
    cfg_wr(dir_word(CODE, 0), BASE);
  endtask

  // The matrix write is carried out between its first valid clock and its answer.
  task automatic sweep_matrix(input bit header);
    bit refused[SWEEP];
    for (int lag = 0; lag < SWEEP; lag++) begin
      bit err;
      int first;
      int answer;
      logic [11:0] seen;
      logic [31:0] value = 32'h4000 | (lag << 8) | (header ? 8'h80 : 8'h00);
      cfg_check(ROW, row_now);
      meet(header, ROW, value, lag, err, first, answer, seen);
      refused[lag] = err;
      if (!err) row_now = value;
      cfg_check(ROW, row_now);
      check(err || lag != 0,
            $sformatf("lag %0d: matrix write taken with the %s in its first clock", lag, header ? "header" : "admission"));
      if (err)
        check(first + lag <= answer,
              $sformatf(
               "lag %0d: matrix write refused by a %s after its answer (clock %0d, answer %0d)",
               lag,
               header ? "header" : "admission",
               first + lag,
               answer
               ));
      $display("matrix, %s %0d clocks after the write: %s, answer after %0d clocks", header ? "header" : "admission",
               lag, err ? "refused" : "taken", answer - first);
      event_end(header);
    end
    for (int lag = 1; lag < SWEEP; lag++)
      check(!(refused[lag] && !refused[lag-1]), $sformatf("refused at lag %0d after taken at lag %0d", lag, lag - 1));
  endtask

  // CASES
  task automatic t_write_at_admission();
    load_code();
    sweep_directory(1'b0);
    sweep_matrix(1'b0);
  endtask

  task automatic t_write_at_header();
    load_code();
    sweep_directory(1'b1);
    sweep_matrix(1'b1);
  endtask

  task automatic t_admit_at_release();
    load_code();
    admit_begin();
    tick();
    admit_end();
    use_check(1, "after one admission");

    // a second admission and the release of the first in one clock
    admit_begin();
    sch_code_rel_valid = 1'b1;
    sch_code_rel_id = CODE[DBD_CODE_W-1:0];
    tick();
    admit_end();
    sch_code_rel_valid = 1'b0;
    use_check(1, "after an admission and a release in one clock");
    cfg_wr(ROW, 32'h1234, 1'b1);
    cfg_wr(dir_word(CODE, 0), BASE, 1'b1);

    release_code();
    use_check(0, "after the last release");
    cfg_wr(ROW, 32'h1234, 1'b0);
    cfg_wr(dir_word(CODE, 0), BASE, 1'b0);
  endtask

  // RUN
  string test_name;

  initial begin
    test_name = case_name();
    reset_dut();
    case (test_name)
      "write_at_admission": t_write_at_admission();
      "write_at_header": t_write_at_header();
      "admit_at_release": t_admit_at_release();
      default: fail($sformatf("unknown case '%s'", test_name));
    endcase
    check(checks > 0, "no check ran");
    $display("%0d checks", checks);
    end_case("tb_meet_ldpc", test_name);
  end

endmodule
