`timescale 1ns / 1ps

module tb_meet_ldpc;

  `include "dbd_defs.vh"

  localparam int WATCHDOG = 20_000;
  localparam int MTX_BOUND = 3;  // answer clocks of a matrix access
  localparam int DIR_BOUND = 1;  // answer clocks of a directory access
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
  logic sch_dec_valid = 1'b0;
  logic ldpc_dec_ready;
  logic [DBD_DESC_W-1:0] sch_dec_desc = '0;
  logic [DBD_DIR_W-1:0] sch_dec_dir = '0;
  logic [DBD_ITER_W-1:0] sch_dec_icap = '0;
  logic ldpc_rd_req;
  logic sch_ldpc_rgnt = 1'b0;
  logic [DBD_CW_WORD_W-1:0] ldpc_rd_word;
  logic sch_ldpc_rvalid = 1'b0;
  logic [DBD_WORD_W-1:0] sch_ldpc_rdata = '0;
  logic ldpc_wr_req;
  logic sch_ldpc_wgnt = 1'b0;
  logic [DBD_CW_WORD_W-1:0] ldpc_wr_word;
  logic [DBD_WORD_W-1:0] ldpc_wr_data;
  logic ldpc_done_valid;
  logic [DBD_DESC_W-1:0] ldpc_done_desc;
  logic [DBD_ITER_W-1:0] ldpc_done_iters;
  logic [DBD_DCLK_W-1:0] ldpc_done_clocks;
  logic ldpc_done_synd_ok;
  logic ldpc_done_crc_ok;

  dbd_ldpc dut (
      .*,
      .cfg_ldpc_valid(cfg_valid),
      .ldpc_cfg_ready(cfg_ready),
      .ldpc_cfg_rdata(cfg_rdata),
      .ldpc_cfg_err  (cfg_err)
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

  task automatic use_check(input int exp, input string when, input int entry = CODE);
    int errors_before = errors;
    cfg_check(dir_word(entry, 3), exp);
    if (errors != errors_before) $display("DIR_USE read %s", when);
  endtask

  function automatic logic [11:0] dir_base();
    return ldpc_dir[CODE*DBD_DIR_W+DBD_DIR_BASE_LSB+:12];
  endfunction

  // EVENTS
  task automatic admit_begin(input int entry = CODE);
    hdr_adm_valid = 1'b1;
    sch_adm_ready = 1'b1;
    hdr_adm_mc = '0;
    hdr_adm_mc[DBD_MC_CODE_LSB+:DBD_CODE_W] = entry[DBD_CODE_W-1:0];
    hdr_adm_mc[DBD_MC_VALID_BIT] = 1'b1;
  endtask

  task automatic admit_end();
    hdr_adm_valid = 1'b0;
    sch_adm_ready = 1'b0;
  endtask

  task automatic release_code(input int entry = CODE);
    sch_code_rel_valid = 1'b1;
    sch_code_rel_id = entry[DBD_CODE_W-1:0];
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

  // DECODE VECTORS
  `include "dbd_vector_lines.svh"

  typedef struct {
    int entry;
    int base;
    int edges;
    int shape;
    logic [DBD_DIR_W-1:0] dir;
  } code_load_t;

  code_load_t loads[$];
  logic [15:0] mtx_image[int];
  logic [DBD_WORD_W-1:0] llr_words[int];
  logic [DBD_WORD_W-1:0] hd_expect[int];
  int dec_entry;
  int dec_cap;
  int dec_iters;
  int dec_synd;
  int dec_crc;
  int dec_clocks;

  task automatic load_vectors();
    int fd;
    string line;
    string folder;
    if (!$value$plusargs("vectors=%s", folder)) folder = ".";
    fd = $fopen({folder, "/meet_ldpc.txt"}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s/meet_ldpc.txt", folder));
      return;
    end
    while ($fgets(line, fd)) begin
      logic [63:0] f[6];
      logic [DBD_WORD_W-1:0] word;
      string rest;
      int n;
      if (skip_line(line)) continue;
      rest = line.substr(2, line.len() - 1);
      case (line[0])
        "C": begin
          n = $sscanf(rest, "%h %h %h %h %h", f[0], f[1], f[2], f[3], f[4]);
          need_fields(n, 5, line);
          loads.push_back('{int'(f[0]), int'(f[1]), int'(f[2]), int'(f[3]), f[4][DBD_DIR_W-1:0]});
        end
        "W": begin
          n = $sscanf(rest, "%h %h", f[0], f[1]);
          need_fields(n, 2, line);
          mtx_image[int'(f[0])] = f[1][15:0];
        end
        "R": begin
          n = $sscanf(rest, "%h %h %h %h %h %h", f[0], f[1], f[2], f[3], f[4], f[5]);
          need_fields(n, 6, line);
          dec_entry = int'(f[0]);
          dec_cap = int'(f[1]);
          dec_iters = int'(f[2]);
          dec_synd = int'(f[3]);
          dec_crc = int'(f[4]);
          dec_clocks = int'(f[5]);
        end
        "L", "H": begin
          n = $sscanf(rest, "%h %h", f[0], word);
          need_fields(n, 2, line);
          if (line[0] == "L") llr_words[int'(f[0])] = word;
          else hd_expect[int'(f[0])] = word;
        end
        default: fail({"unknown vector line: ", line});
      endcase
    end
    $fclose(fd);
    check(loads.size() == 2 && llr_words.num() > 0 && hd_expect.num() > 0,
          $sformatf("vectors give %0d codes, %0d LLR words, %0d decision words", loads.size(), llr_words.num(),
                    hd_expect.num()));
  endtask

  // LLR BUFFER
  // Every request is granted at once, and read data follows three clocks after the grant.
  int read_word[3];
  bit read_valid[3];
  logic [DBD_WORD_W-1:0] hd_got[int];

  always @(negedge clk) begin
    sch_ldpc_rvalid = read_valid[2];
    sch_ldpc_rdata  = read_valid[2] && llr_words.exists(read_word[2]) ? llr_words[read_word[2]] : 'x;
    if (read_valid[2]) check(llr_words.exists(read_word[2]), $sformatf("read of LLR word %0d", read_word[2]));
    read_valid[2] = read_valid[1];
    read_word[2] = read_word[1];
    read_valid[1] = read_valid[0];
    read_word[1] = read_word[0];
    sch_ldpc_rgnt = ldpc_rd_req;
    read_valid[0] = rst_n && ldpc_rd_req;
    read_word[0] = int'(ldpc_rd_word);
    sch_ldpc_wgnt = ldpc_wr_req;
    if (rst_n && ldpc_wr_req) begin
      check(!hd_got.exists(int'(ldpc_wr_word)), $sformatf("decision word %0d written twice", ldpc_wr_word));
      hd_got[int'(ldpc_wr_word)] = ldpc_wr_data;
    end
  end

  // DONE REPORT
  int done_count = 0;
  logic [DBD_DESC_W-1:0] done_desc;
  int done_iters;
  int done_clocks;
  bit done_synd;
  bit done_crc;

  always @(posedge clk) begin
    if (rst_n && ldpc_done_valid) begin
      done_count++;
      done_desc = ldpc_done_desc;
      done_iters = ldpc_done_iters;
      done_clocks = ldpc_done_clocks;
      done_synd = ldpc_done_synd_ok;
      done_crc = ldpc_done_crc_ok;
    end
  end

  // ANSWER CLOCKS AND MATRIX PORT
  // Counted from the clock in which valid is first seen high. The port is the decoder's while fe_gnt is high.
  // The port signals are read at the bound probe, so only its bind names signals inside ldpc.
  wire fe_re = dut.u_ldpc_probe.fe_re;
  wire fe_gnt = dut.u_ldpc_probe.fe_gnt;
  bit valid_before = 1'b0;
  int rise_cycle = 0;
  bit rise_reading = 1'b0;
  int answer_clocks = -1;
  int port_taken = 0;
  int port_met = 0;

  always @(posedge clk) begin
    if (rst_n && cfg_valid && !valid_before) begin
      rise_cycle = cycle;
      rise_reading = fe_re;
    end
    if (rst_n && cfg_valid && cfg_ready) answer_clocks = cycle - rise_cycle;
    if (rst_n && !fe_gnt) begin
      port_taken++;
      if (fe_re) port_met++;
    end
    valid_before = cfg_valid;
  end

  // ACCESSES IN MID-DECODE
  int dec_port_accesses = 0;  // accesses that take the matrix port while the codeword decodes

  // One access, started in a clock in which the decoder reads the matrix RAM.
  task automatic decode_access(input bit write, input int addr, input logic [31:0] data, input logic [31:0] exp_data,
                               input bit exp_err, input string what);
    int guard = 0;
    int taken_before;
    int met_before;
    bit matrix = addr < 32'h1000;
    bit takes_port = matrix && !(write && exp_err);
    while (!fe_re && guard < 200) begin
      tick();
      guard++;
    end
    taken_before = port_taken;
    met_before = port_met;
    answer_clocks = -1;
    if (write) cfg_wr(addr, data, exp_err);
    else cfg_check(addr, exp_data);
    if (takes_port) dec_port_accesses++;
    check(rise_reading, {what, ": the decoder was not reading the matrix RAM when the access arrived"});
    check(done_count == 0 && !ldpc_dec_ready, {what, ": the codeword was no longer decoding"});
    if (matrix)
      check(answer_clocks >= 1 && answer_clocks <= MTX_BOUND,
            $sformatf("%s: answer after %0d clocks, bound %0d", what, answer_clocks, MTX_BOUND));
    else
      check(answer_clocks == DIR_BOUND,
            $sformatf("%s: answer after %0d clocks, expected %0d", what, answer_clocks, DIR_BOUND));
    if (takes_port)
      check(port_taken - taken_before == 1 && port_met - met_before == 1,
            $sformatf("%s: matrix port taken from the decoder in %0d clocks, %0d of them with a read waiting",
                      what, port_taken - taken_before, port_met - met_before));
    $display("%s: answer after %0d clocks", what, answer_clocks);
  endtask

  task automatic load_codes();
    foreach (mtx_image[a]) cfg_wr(a, {16'd0, mtx_image[a]});
    foreach (loads[i]) begin
      cfg_wr(dir_word(loads[i].entry, 0), loads[i].base);
      cfg_wr(dir_word(loads[i].entry, 2), loads[i].edges);
      cfg_wr(dir_word(loads[i].entry, 1), loads[i].shape);
      check(ldpc_dir[loads[i].entry*DBD_DIR_W+:DBD_DIR_W] === loads[i].dir,
            $sformatf("ldpc_dir entry %0d %09h, expected %09h", loads[i].entry,
                      ldpc_dir[loads[i].entry*DBD_DIR_W+:DBD_DIR_W], loads[i].dir));
    end
  endtask

  task automatic dispatch(input int entry, input int desc, input int cap);
    int guard = 0;
    while (!ldpc_dec_ready && guard < 100) begin
      tick();
      guard++;
    end
    check(ldpc_dec_ready, "decoder not ready for the dispatch");
    sch_dec_valid = 1'b1;
    sch_dec_desc = desc[DBD_DESC_W-1:0];
    sch_dec_dir = ldpc_dir[entry*DBD_DIR_W+:DBD_DIR_W];
    sch_dec_icap = cap[DBD_ITER_W-1:0];
    tick();
    sch_dec_valid = 1'b0;
  endtask

  // Matrix and directory writes to a code that is not held, and a matrix write to the held code in flight,
  // each arriving in a clock in which the decoder reads the matrix RAM. The codeword must decode as the model
  // says, and each matrix access that takes the port may add one clock to its decode.
  localparam int DESC = 42;
  localparam int ROUNDS = 3;

  task automatic t_write_during_decode();
    code_load_t other;
    code_load_t held;
    int guard = 0;
    load_vectors();
    foreach (loads[i]) begin
      if (loads[i].entry == dec_entry) held = loads[i];
      else other = loads[i];
    end
    load_codes();

    // held from its admission, as in the system
    admit_begin(dec_entry);
    tick();
    admit_end();
    use_check(1, "after the admission", dec_entry);
    dispatch(dec_entry, DESC, dec_cap);
    tick(48);

    for (int round = 0; round < ROUNDS; round++) begin
      int row = other.base + 5 + 31 * round;
      int held_row = held.base + 7 + 29 * round;
      logic [15:0] word = mtx_image[row] ^ 16'h5A5A;
      decode_access(1'b1, row, word, 0, 1'b0, $sformatf("round %0d, matrix write to code %0d", round, other.entry));
      decode_access(1'b0, row, 0, word, 1'b0, $sformatf("round %0d, matrix read-back", round));
      if (round == 0) begin
        logic [11:0] base = 12'(other.base + 2048);
        logic [DBD_DIR_W-1:0] entry = other.dir;
        entry[DBD_DIR_BASE_LSB+:12] = base;
        decode_access(1'b1, dir_word(other.entry, 0), base, 0, 1'b0,
                      $sformatf("round %0d, DIR_BASE write to code %0d", round, other.entry));
        decode_access(1'b0, dir_word(other.entry, 0), 0, base, 1'b0, $sformatf("round %0d, DIR_BASE read-back", round));
        check(ldpc_dir[other.entry*DBD_DIR_W+:DBD_DIR_W] === entry,
              $sformatf("ldpc_dir entry %0d %09h after the write, expected %09h", other.entry,
                        ldpc_dir[other.entry*DBD_DIR_W+:DBD_DIR_W], entry));
      end
      decode_access(1'b1, held_row, mtx_image[held_row] ^ 16'hFFFF, 0, 1'b1,
                    $sformatf("round %0d, matrix write to the held code %0d", round, held.entry));
      decode_access(1'b0, held_row, 0, mtx_image[held_row], 1'b0, $sformatf("round %0d, held row read-back", round));
      tick(100);
    end

    // the codeword in flight
    while (done_count == 0 && guard < 5000) begin
      tick();
      guard++;
    end
    check(done_count == 1, $sformatf("%0d done reports for one dispatch", done_count));
    check(done_desc === DESC, $sformatf("done descriptor %0d, expected %0d", done_desc, DESC));
    check(done_iters == dec_iters, $sformatf("%0d iterations, model %0d", done_iters, dec_iters));
    check(done_synd == dec_synd, $sformatf("syndrome zero %0d, model %0d", done_synd, dec_synd));
    check(done_crc == dec_crc, $sformatf("CRC good %0d, model %0d", done_crc, dec_crc));
    check(done_clocks >= dec_clocks && done_clocks <= dec_clocks + dec_port_accesses,
          $sformatf("%0d decode clocks, model %0d and at most %0d taken by matrix accesses", done_clocks,
                    dec_clocks, dec_port_accesses));
    check(hd_got.num() == hd_expect.num(),
          $sformatf("%0d decision words written, expected %0d", hd_got.num(), hd_expect.num()));
    foreach (hd_expect[w])
      check(hd_got.exists(w) && hd_got[w] === hd_expect[w], $sformatf("decision word %0d differs from the model", w));
    $display("decoded in %0d clocks, model %0d, %0d matrix accesses took the port", done_clocks, dec_clocks,
             dec_port_accesses);

    release_code(dec_entry);
    use_check(0, "after the release", dec_entry);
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
      "write_during_decode": t_write_during_decode();
      default: fail($sformatf("unknown case '%s'", test_name));
    endcase
    check(checks > 0, "no check ran");
    $display("%0d checks", checks);
    end_case("tb_meet_ldpc", test_name);
  end

endmodule
