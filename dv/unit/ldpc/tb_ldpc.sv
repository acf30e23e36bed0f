// Unit testbench of dbd_ldpc against the reference model's vectors.
module tb_ldpc;

  `include "dbd_defs.vh"

  localparam int MAX_CASE_CLOCKS = 200000;
  localparam int WORD_W = DBD_WORD_W;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #6.25 clk = ~clk;

  // DUT
  logic [DBD_CFG_AW-1:0] cfg_addr = '0;
  logic [31:0] cfg_wdata = '0;
  logic cfg_write = 1'b0;
  logic cfg_ldpc_valid = 1'b0;
  logic ldpc_cfg_ready;
  logic [31:0] ldpc_cfg_rdata;
  logic ldpc_cfg_err;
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
  logic [WORD_W-1:0] sch_ldpc_rdata = '0;
  logic ldpc_wr_req;
  logic sch_ldpc_wgnt = 1'b0;
  logic [DBD_CW_WORD_W-1:0] ldpc_wr_word;
  logic [WORD_W-1:0] ldpc_wr_data;
  logic ldpc_done_valid;
  logic [DBD_DESC_W-1:0] ldpc_done_desc;
  logic [DBD_ITER_W-1:0] ldpc_done_iters;
  logic [DBD_DCLK_W-1:0] ldpc_done_clocks;
  logic ldpc_done_synd_ok;
  logic ldpc_done_crc_ok;

  dbd_ldpc dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_addr          (cfg_addr),
      .cfg_wdata         (cfg_wdata),
      .cfg_write         (cfg_write),
      .cfg_ldpc_valid    (cfg_ldpc_valid),
      .ldpc_cfg_ready    (ldpc_cfg_ready),
      .ldpc_cfg_rdata    (ldpc_cfg_rdata),
      .ldpc_cfg_err      (ldpc_cfg_err),
      .ldpc_dir          (ldpc_dir),
      .hdr_adm_valid     (hdr_adm_valid),
      .sch_adm_ready     (sch_adm_ready),
      .hdr_adm_mc        (hdr_adm_mc),
      .hdr_code_pend     (hdr_code_pend),
      .sch_code_rel_valid(sch_code_rel_valid),
      .sch_code_rel_id   (sch_code_rel_id),
      .sch_dec_valid     (sch_dec_valid),
      .ldpc_dec_ready    (ldpc_dec_ready),
      .sch_dec_desc      (sch_dec_desc),
      .sch_dec_dir       (sch_dec_dir),
      .sch_dec_icap      (sch_dec_icap),
      .ldpc_rd_req       (ldpc_rd_req),
      .sch_ldpc_rgnt     (sch_ldpc_rgnt),
      .ldpc_rd_word      (ldpc_rd_word),
      .sch_ldpc_rvalid   (sch_ldpc_rvalid),
      .sch_ldpc_rdata    (sch_ldpc_rdata),
      .ldpc_wr_req       (ldpc_wr_req),
      .sch_ldpc_wgnt     (sch_ldpc_wgnt),
      .ldpc_wr_word      (ldpc_wr_word),
      .ldpc_wr_data      (ldpc_wr_data),
      .ldpc_done_valid   (ldpc_done_valid),
      .ldpc_done_desc    (ldpc_done_desc),
      .ldpc_done_iters   (ldpc_done_iters),
      .ldpc_done_clocks  (ldpc_done_clocks),
      .ldpc_done_synd_ok (ldpc_done_synd_ok),
      .ldpc_done_crc_ok  (ldpc_done_crc_ok)
  );

  // RESULTS
  int errors = 0;
  int checks = 0;

  task automatic fail(input string msg);
    errors++;
    $display("FAIL %0t: %s", $time, msg);
  endtask

  task automatic expect_eq(input longint got, input longint want, input string what);
    checks++;
    if (got !== want) fail($sformatf("%s: got %0d, expected %0d", what, got, want));
  endtask

  // CODE TABLE
  bit code_present[DBD_NCODE];
  int code_cols[DBD_NCODE];
  int code_kcols[DBD_NCODE];
  int code_layers[DBD_NCODE];
  int code_base[DBD_NCODE];
  int code_edges[DBD_NCODE];
  int code_clocks[DBD_NCODE];
  int code_overhead[DBD_NCODE];
  bit [DBD_DIR_W-1:0] code_dir[DBD_NCODE];
  bit [15:0] mtx_image[1 << DBD_MTX_AW];
  bit mtx_loaded[1 << DBD_MTX_AW];
  string vec_dir;

  task automatic read_codes();
    int fd;
    int code;
    string key;
    string line;
    int index;
    string name;
    int address;
    int word;
    fd = $fopen({vec_dir, "/codes.txt"}, "r");
    if (fd == 0) begin
      fail("cannot open codes.txt");
      $finish;
    end
    index = -1;
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      code = $sscanf(line, "%s", key);
      if (key == "code") begin
        int c, k, l, b, e, t, a;
        longint d;
        code = $sscanf(
            line,
            "code %d %s cols %d kcols %d layers %d base %d edges %d dir 0x%h clocks %d overhead %d",
            index,
            name,
            c,
            k,
            l,
            b,
            e,
            d,
            t,
            a
        );
        if (code != 10) fail($sformatf("bad code line: %s", line));
        code_present[index] = 1'b1;
        code_cols[index] = c;
        code_kcols[index] = k;
        code_layers[index] = l;
        code_base[index] = b;
        code_edges[index] = e;
        code_dir[index] = d[DBD_DIR_W-1:0];
        code_clocks[index] = t;
        code_overhead[index] = a;
      end else if (key == "matrix") begin
        int pos;
        string rest;
        code = $sscanf(line, "matrix %d", address);
        if (code != 1) fail($sformatf("bad matrix line: %s", line));
        // skip "matrix" and the address, then read 4-digit words
        pos  = 7;
        while (pos < line.len() && line.getc(pos) != " ") pos++;
        while (pos < line.len()) begin
          while (pos < line.len() && (line.getc(pos) == " " || line.getc(pos) == "\n")) pos++;
          if (pos >= line.len()) break;
          rest = line.substr(pos, pos + 3);
          word = rest.atohex();
          mtx_image[address] = word[15:0];
          mtx_loaded[address] = 1'b1;
          address++;
          pos += 4;
        end
      end else if (key != "layer" && key != "end") begin
        fail($sformatf("unknown line in codes.txt: %s", line));
      end
    end
    $fclose(fd);
    begin
      int present = 0;
      foreach (code_present[e]) present += code_present[e];
      if (present == 0) fail("codes.txt defines no code");
    end
  endtask

  // CONFIGURATION BUS
  task automatic cfg_access(input bit write, input int word_addr, input bit [31:0] data,
                            output bit [31:0] rdata, output bit err);
    int wait_clocks;
    @(negedge clk);
    cfg_addr = word_addr[DBD_CFG_AW-1:0];
    cfg_wdata = data;
    cfg_write = write;
    cfg_ldpc_valid = 1'b1;
    wait_clocks = 0;
    // ready is seen mid-clock, and valid stays up until the clock after it
    do begin
      @(negedge clk);
      wait_clocks++;
    end while (!ldpc_cfg_ready && wait_clocks < 100);
    if (!ldpc_cfg_ready) fail("configuration access not answered");
    if (wait_clocks > 60) fail("configuration answer later than 60 clocks");
    rdata = ldpc_cfg_rdata;
    err   = ldpc_cfg_err;
    @(negedge clk);
    cfg_ldpc_valid = 1'b0;
    cfg_write = 1'b0;
  endtask

  task automatic cfg_write_ok(input int word_addr, input bit [31:0] data);
    bit [31:0] rdata;
    bit err;
    cfg_access(1'b1, word_addr, data, rdata, err);
    expect_eq(err, 0, $sformatf("write to 0x%0h answered with an error", word_addr));
  endtask

  task automatic load_codes();
    bit [31:0] rdata;
    bit err;
    for (int a = 0; a < (1 << DBD_MTX_AW); a++) begin
      if (mtx_loaded[a]) cfg_write_ok(a, {16'd0, mtx_image[a]});
    end
    for (int e = 0; e < DBD_NCODE; e++) begin
      if (!code_present[e]) continue;
      cfg_write_ok(32'h1000 + 4 * e + 0, code_base[e]);
      cfg_write_ok(32'h1000 + 4 * e + 2, code_edges[e]);
      cfg_write_ok(32'h1000 + 4 * e + 1,
                   code_layers[e] | (code_cols[e] << 8) | (code_kcols[e] << 16));
      expect_eq(ldpc_dir[e*DBD_DIR_W+:DBD_DIR_W], code_dir[e], $sformatf("ldpc_dir entry %0d", e));
    end
    // read back a sample of the matrix and every directory word
    for (int a = 0; a < (1 << DBD_MTX_AW); a += 37) begin
      if (!mtx_loaded[a]) continue;
      cfg_access(1'b0, a, 0, rdata, err);
      expect_eq(rdata, mtx_image[a], $sformatf("matrix read-back at %0d", a));
    end
    for (int e = 0; e < DBD_NCODE; e++) begin
      if (!code_present[e]) continue;
      cfg_access(1'b0, 32'h1000 + 4 * e + 1, 0, rdata, err);
      expect_eq(rdata, code_layers[e] | (code_cols[e] << 8) | (code_kcols[e] << 16),
                "DIR_SHAPE read-back");
    end
    cfg_access(1'b0, 32'h1040, 0, rdata, err);
    expect_eq(err, 1, "access outside the region refused");
  endtask

  // LLR BUFFER MODEL
  bit [WORD_W-1:0] llr_words[DBD_Z*2];
  bit [WORD_W-1:0] hd_expect[DBD_PAGE_WORDS];
  bit [WORD_W-1:0] hd_got[DBD_PAGE_WORDS];
  bit hd_written[DBD_PAGE_WORDS];
  int grant_pct = 100;
  int held_clocks = 0;
  int raw_stalls = 0;
  int fetch_empty = 0;  // clocks in which the issue waited for the matrix prefetch
  bit [DBD_CW_WORD_W-1:0] rd_pipe_word[3];
  bit rd_pipe_valid[3];
  bit hold_first_write = 1'b0;  // no write grant in the first clock of a request
  bit wr_req_before = 1'b0;
  bit wgnt_before = 1'b0;
  int first_writes_held = 0;
  int storm_max = 0;  // longest withheld run of the storm pass, 0 without the storm
  bit withheld_runs = 1'b0;  // the port is taken in runs of 1 to storm_max clocks
  int withhold_left = 0;
  int write_wait = 0;
  int read_wait = 0;
  int longest_write_wait = 0;
  int longest_read_wait = 0;
  int write_next = 0;  // next write-back word in order
  int case_words = 0;
  bit case_single_column = 1'b0;
  int storm_first_writes_held = 0;  // single-column cases only
  int storm_tail_waits = 0;  // second-last word of a single-column case held

  always @(negedge clk) begin
    // the scheduler side is reset with the decoder
    if (!rst_n) begin
      rd_pipe_valid[0] = 1'b0;
      rd_pipe_valid[1] = 1'b0;
      rd_pipe_valid[2] = 1'b0;
      wr_req_before = 1'b0;
      wgnt_before = 1'b0;
    end
    // read data three clocks after the grant
    sch_ldpc_rvalid = rd_pipe_valid[2];
    sch_ldpc_rdata = rd_pipe_valid[2] ? llr_words[rd_pipe_word[2]] : {WORD_W{1'bx}};
    rd_pipe_valid[2] = rd_pipe_valid[1];
    rd_pipe_word[2] = rd_pipe_word[1];
    rd_pipe_valid[1] = rd_pipe_valid[0];
    rd_pipe_word[1] = rd_pipe_word[0];
    sch_ldpc_rgnt = ldpc_rd_req && ($urandom_range(99) < grant_pct);
    sch_ldpc_wgnt = ldpc_wr_req && ($urandom_range(99) < grant_pct);

    // port taken by a higher requester for a run of clocks
    if (withheld_runs) begin
      if (withhold_left == 0 && $urandom_range(3) == 0) withhold_left = $urandom_range(storm_max, 1);
      if (withhold_left > 0) begin
        sch_ldpc_rgnt = 1'b0;
        sch_ldpc_wgnt = 1'b0;
        withhold_left--;
      end
    end

    rd_pipe_valid[0] = ldpc_rd_req && sch_ldpc_rgnt;
    rd_pipe_word[0] = ldpc_rd_word;
    if (ldpc_rd_req && !sch_ldpc_rgnt) held_clocks++;
    read_wait = (ldpc_rd_req && !sch_ldpc_rgnt) ? read_wait + 1 : 0;
    if (read_wait > longest_read_wait) longest_read_wait = read_wait;
    if (hold_first_write && ldpc_wr_req && (!wr_req_before || wgnt_before)) begin
      sch_ldpc_wgnt = 1'b0;
      first_writes_held++;
    end
    if (storm_max > 0 && case_single_column && ldpc_wr_req && !sch_ldpc_wgnt
        && (!wr_req_before || wgnt_before))
      storm_first_writes_held++;
    wr_req_before = ldpc_wr_req;
    wgnt_before = sch_ldpc_wgnt;
    if (ldpc_wr_req && !sch_ldpc_wgnt) held_clocks++;
    write_wait = (ldpc_wr_req && !sch_ldpc_wgnt) ? write_wait + 1 : 0;
    if (write_wait > longest_write_wait) longest_write_wait = write_wait;
    if (storm_max > 0 && case_single_column && write_wait == 1 && ldpc_wr_word == case_words - 2)
      storm_tail_waits++;
    if (ldpc_wr_req && sch_ldpc_wgnt) begin
      if (ldpc_wr_word != write_next)
        fail($sformatf("write-back word %0d written where word %0d was next", ldpc_wr_word, write_next));
      write_next = ldpc_wr_word + 1;
      if (ldpc_wr_word >= DBD_PAGE_WORDS) begin
        fail($sformatf("write-back word %0d outside the first page", ldpc_wr_word));
      end else begin
        if (hd_written[ldpc_wr_word])
          fail($sformatf("write-back word %0d written twice", ldpc_wr_word));
        hd_written[ldpc_wr_word] = 1'b1;
        hd_got[ldpc_wr_word] = ldpc_wr_data;
      end
    end
    if (dut.u_ldpc_probe.raw_stall) raw_stalls++;
    if (dut.u_ldpc_probe.fetch_empty) fetch_empty++;
  end

  // DONE MONITOR
  bit done_seen;
  bit [DBD_DESC_W-1:0] done_desc;
  int done_iters;
  int done_clocks;
  bit done_synd;
  bit done_crc;
  int dispatch_count = 0;

  always @(posedge clk) begin
    if (rst_n && ldpc_done_valid) begin
      if (done_seen) fail("second done report for one dispatch");
      done_seen <= 1'b1;
      done_desc <= ldpc_done_desc;
      done_iters <= ldpc_done_iters;
      done_clocks <= ldpc_done_clocks;
      done_synd <= ldpc_done_synd_ok;
      done_crc <= ldpc_done_crc_ok;
    end
  end

  // CASES
  int fd_cases;
  int case_count = 0;
  int cap_cases = 0;
  int early_cases = 0;
  int stall_code_stalls = 0;
  int matrix_reads = 1;  // matrix reads in each decode that meets configuration accesses
  int single_column_cases = 0;  // cases whose last write-back word holds one column

  task automatic run_case(input int number, input int code, input int cap, input int iters,
                          input int synd, input int crc, input bit cfg_during);
    int clocks;
    int words;
    int bound;
    int limit;
    bit [31:0] rdata;
    bit err;
    int stalls_before;
    int eff_cap;
    eff_cap = (cap == 0) ? 1 : cap;
    words   = (code_kcols[code] + 5) / 6;
    for (int w = 0; w < DBD_PAGE_WORDS; w++) hd_written[w] = 1'b0;
    write_next = 0;
    case_words = words;
    case_single_column = code_kcols[code] % 6 == 1;
    held_clocks = 0;
    stalls_before = raw_stalls;
    done_seen = 1'b0;
    @(negedge clk);
    while (!ldpc_dec_ready) @(negedge clk);
    sch_dec_valid = 1'b1;
    sch_dec_desc  = number[DBD_DESC_W-1:0];
    sch_dec_dir   = ldpc_dir[code*DBD_DIR_W+:DBD_DIR_W];
    sch_dec_icap  = cap[DBD_ITER_W-1:0];
    @(negedge clk);
    sch_dec_valid = 1'b0;
    sch_dec_dir   = '0;
    dispatch_count++;
    if (cfg_during) begin
      repeat (code_cols[code] + 20) @(negedge clk);
      for (int r = 0; r < matrix_reads; r++) begin
        int address = code_base[code] + (3 + 7 * r) % code_edges[code];
        cfg_access(1'b0, address, 0, rdata, err);
        expect_eq(rdata, mtx_image[address], "matrix read during decoding");
      end
    end
    clocks = 0;
    limit  = MAX_CASE_CLOCKS;
    while (!done_seen && clocks < limit) begin
      @(posedge clk);
      clocks++;
    end
    if (!done_seen) begin
      fail($sformatf("case %0d: watchdog, no done report", number));
      return;
    end
    expect_eq(done_desc, number % (1 << DBD_DESC_W), $sformatf("case %0d desc", number));
    expect_eq(done_iters, iters, $sformatf("case %0d iterations", number));
    expect_eq(done_synd, synd, $sformatf("case %0d syndrome zero", number));
    expect_eq(done_crc, crc, $sformatf("case %0d CRC good", number));
    for (int w = 0; w < words; w++) begin
      checks++;
      if (!hd_written[w]) fail($sformatf("case %0d: word %0d not written", number, w));
      else if (hd_got[w] !== hd_expect[w])
        fail($sformatf("case %0d: word %0d hard decisions differ", number, w));
    end
    for (int w = words; w < DBD_PAGE_WORDS; w++) begin
      if (hd_written[w]) fail($sformatf("case %0d: word %0d written beyond K", number, w));
    end
    // clock bound, extended by every clock a grant was held back or the matrix port was taken
    bound = code_overhead[code] + (iters + 1) * code_clocks[code] + held_clocks
        + (cfg_during ? 4 * matrix_reads : 0);
    checks++;
    if (done_clocks > bound || done_clocks < code_cols[code] + code_edges[code]) begin
      fail($sformatf(
           "case %0d: %0d clocks outside [%0d, %0d]",
           number,
           done_clocks,
           code_cols[code] + code_edges[code],
           bound
           ));
    end
    if (grant_pct == 100 && !withheld_runs && !hold_first_write && !cfg_during && iters == eff_cap) begin
      expect_eq(done_clocks, code_overhead[code] + eff_cap * code_clocks[code], $sformatf(
                "case %0d clocks at the cap", number));
    end
    if (code >= 10) stall_code_stalls += raw_stalls - stalls_before;
    if (code_kcols[code] % 6 == 1) single_column_cases++;
    if (iters == eff_cap) cap_cases++;
    else early_cases++;
    case_count++;
  endtask

  int last_case[6];

  task automatic run_cases(input int pass_index);
    string line;
    string key;
    int code;
    int number, cidx, cap, iters, synd, crc, w;
    bit [WORD_W-1:0] value;
    fd_cases = $fopen({vec_dir, "/cases.txt"}, "r");
    if (fd_cases == 0) begin
      fail("cannot open cases.txt");
      return;
    end
    while ($fgets(
        line, fd_cases
    )) begin
      if (line.len() < 2 || line.substr(0, 0) == "#") continue;
      code = $sscanf(line, "%s", key);
      if (key == "case") begin
        code = $sscanf(line, "case %d %d %d %d %d %d", number, cidx, cap, iters, synd, crc);
        if (code != 6 || !code_present[cidx]) fail($sformatf("bad case line: %s", line));
        for (int i = 0; i < DBD_PAGE_WORDS; i++) hd_expect[i] = '0;
      end else if (key == "llr") begin
        code = $sscanf(line, "llr %d %h", w, value);
        if (code != 2 || w < 0 || w >= DBD_Z * 2) fail($sformatf("bad llr line: %s", line));
        else llr_words[w] = value;
      end else if (key == "hd") begin
        code = $sscanf(line, "hd %d %h", w, value);
        if (code != 2 || w < 0 || w >= DBD_PAGE_WORDS) fail($sformatf("bad hd line: %s", line));
        else hd_expect[w] = value;
      end else if (key == "endcase") begin
        withheld_runs = pass_index == 2;
        if (pass_index == 0 || pass_index == 2) grant_pct = 100;
        else if (storm_max > 0) grant_pct = 50;
        else grant_pct = 20 + $urandom_range(60);
        run_case(number, cidx, cap, iters, synd, crc, pass_index == 1 && (number % 3 == 0));
        last_case = '{number, cidx, cap, iters, synd, crc};
      end else begin
        fail($sformatf("unknown line in cases.txt: %s", line));
      end
    end
    $fclose(fd_cases);
  endtask

  // IN-USE PROTECTION
  task automatic protection_test();
    bit [31:0] rdata;
    bit err;
    int code = 1;
    // one burst admitted with the code
    @(negedge clk);
    hdr_adm_valid = 1'b1;
    sch_adm_ready = 1'b1;
    hdr_adm_mc = '0;
    hdr_adm_mc[DBD_MC_CODE_LSB+:DBD_CODE_W] = code[DBD_CODE_W-1:0];
    @(negedge clk);
    hdr_adm_valid = 1'b0;
    sch_adm_ready = 1'b0;
    cfg_access(1'b0, 32'h1000 + 4 * code + 3, 0, rdata, err);
    expect_eq(rdata, 1, "DIR_USE after one admission");
    cfg_access(1'b1, code_base[code] + 5, 32'h0, rdata, err);
    expect_eq(err, 1, "matrix write inside an in-use code refused");
    cfg_access(1'b1, code_base[code] + code_edges[code], {
               16'd0, mtx_image[code_base[code]+code_edges[code]]}, rdata, err);
    expect_eq(err, 0, "matrix write just past an in-use code accepted");
    cfg_access(1'b1, 32'h1000 + 4 * code + 0, 32'h0, rdata, err);
    expect_eq(err, 1, "directory write to an in-use entry refused");
    cfg_access(1'b0, code_base[code] + 5, 0, rdata, err);
    expect_eq(rdata, mtx_image[code_base[code]+5],
              "refused matrix write changed nothing");
    cfg_access(1'b1, 32'h1000 + 4 * code + 3, 32'h0, rdata, err);
    expect_eq(err, 1, "write to DIR_USE refused");
    // release, then the same writes pass
    @(negedge clk);
    sch_code_rel_valid = 1'b1;
    sch_code_rel_id = code[DBD_CODE_W-1:0];
    @(negedge clk);
    sch_code_rel_valid = 1'b0;
    cfg_access(1'b0, 32'h1000 + 4 * code + 3, 0, rdata, err);
    expect_eq(rdata, 0, "DIR_USE after release");
    cfg_access(1'b1, code_base[code] + 5, {16'd0, mtx_image[code_base[code]+5]}, rdata, err);
    expect_eq(err, 0, "matrix write after release accepted");
    cfg_access(1'b1, 32'h1000 + 4 * code + 0, code_base[code], rdata, err);
    expect_eq(err, 0, "directory write after release accepted");
    // a header waiting for admission holds the code too
    hdr_code_pend[code] = 1'b1;
    cfg_access(1'b1, code_base[code] + 5, {16'd0, mtx_image[code_base[code]+5]}, rdata, err);
    expect_eq(err, 1, "matrix write refused while a header waits with the code");
    cfg_access(1'b1, 32'h1000 + 4 * code + 0, code_base[code], rdata, err);
    expect_eq(err, 1, "directory write refused while a header waits with the code");
    cfg_access(1'b1, 32'h1000 + 4 * (code + 1) + 0, code_base[code+1], rdata, err);
    expect_eq(err, 0, "directory write to another code accepted while a header waits");
    hdr_code_pend = '0;
    cfg_access(1'b1, 32'h1000 + 4 * code + 0, code_base[code], rdata, err);
    expect_eq(err, 0, "directory write accepted once the header has gone");
  endtask

  // RESET IN MID-DECODE
  task automatic reset_test();
    bit [31:0] rdata;
    bit err;
    int code;
    code = last_case[1];
    grant_pct = 100;
    withheld_runs = 1'b0;
    done_seen = 1'b0;
    @(negedge clk);
    while (!ldpc_dec_ready) @(negedge clk);
    sch_dec_valid = 1'b1;
    sch_dec_desc  = '0;
    sch_dec_dir   = ldpc_dir[code*DBD_DIR_W+:DBD_DIR_W];
    sch_dec_icap  = 6'd20;
    @(negedge clk);
    sch_dec_valid = 1'b0;
    repeat (code_cols[code] + 40) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // an access in the first clock after reset
    cfg_access(1'b0, 32'h1000 + 4 * code + 1, 0, rdata, err);
    expect_eq(rdata, 0, "directory entry invalid after reset");
    expect_eq(ldpc_dir, 0, "ldpc_dir cleared by reset");
    expect_eq(ldpc_dec_ready, 1, "decoder idle after reset");
    repeat (200) @(negedge clk);
    expect_eq(done_seen, 0, "no report for a decode cut by reset");
    expect_eq(ldpc_rd_req | ldpc_wr_req, 0, "no request after reset");
    // the matrix RAM keeps its contents, the directory is written again
    for (int e = 0; e < DBD_NCODE; e++) begin
      if (!code_present[e]) continue;
      cfg_write_ok(32'h1000 + 4 * e + 0, code_base[e]);
      cfg_write_ok(32'h1000 + 4 * e + 2, code_edges[e]);
      cfg_write_ok(32'h1000 + 4 * e + 1,
                   code_layers[e] | (code_cols[e] << 8) | (code_kcols[e] << 16));
    end
    run_case(last_case[0], last_case[1], last_case[2], last_case[3], last_case[4], last_case[5],
             1'b0);
  endtask

  // WATCHDOG
  initial begin
    #(64'd2_000_000_000);
    $display("FAIL watchdog expired");
    $finish;
  end

  // MAIN
  initial begin
    if (!$value$plusargs("vectors=%s", vec_dir)) vec_dir = ".";
    // back-to-back matrix reads take the port often enough to empty the prefetch queue
    if ($value$plusargs("matrix_reads=%d", matrix_reads) && matrix_reads < 1) fail("+matrix_reads below 1");
    hold_first_write = $test$plusargs("hold_first_write");
    // +grant_storm=N adds a pass with the port taken in runs of up to N clocks, after one at half the grants
    if ($value$plusargs("grant_storm=%d", storm_max) && storm_max < 1) fail("+grant_storm below 1");
    read_codes();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    load_codes();
    protection_test();
    run_cases(0);
    run_cases(1);
    if (storm_max > 0) run_cases(2);
    if (case_count > 0) reset_test();
    if (case_count == 0) fail("no cases run");
    if (code_present[10] && stall_code_stalls == 0) fail("the stall code never stalled");
    if (matrix_reads > 1 && fetch_empty == 0) fail("the matrix prefetch never ran empty during a decode");
    if (hold_first_write && (first_writes_held == 0 || single_column_cases == 0))
      fail("no write grant held in the first clock of a single-column word case");
    if (storm_max > 0) begin
      if (storm_first_writes_held == 0 || storm_tail_waits == 0)
        fail("no single-column case had a write grant held in a request's first clock and at its second-last word");
      if (longest_write_wait < storm_max / 2 || longest_read_wait < storm_max / 2)
        fail($sformatf("longest withheld write %0d and read %0d clocks, below half of %0d",
                       longest_write_wait, longest_read_wait, storm_max));
    end
    $display("cases %0d (%0d at the cap, %0d early), checks %0d, read-after-write stall clocks %0d, prefetch empty %0d",
             case_count, cap_cases, early_cases, checks, raw_stalls, fetch_empty);
    if (storm_max > 0)
      $display("storm: %0d first write clocks held, %0d second-last words held, longest wait write %0d read %0d",
               storm_first_writes_held, storm_tail_waits, longest_write_wait, longest_read_wait);
    if (errors == 0) $display("PASS ldpc");
    else $display("FAIL ldpc: %0d errors", errors);
    $finish;
  end

endmodule
