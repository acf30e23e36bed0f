// Unit testbench of dbd_hdr, driven from the reference model's vector files.

module tb_hdr;

  `include "dbd_defs.vh"

  localparam CLK_HALF = 5;
  localparam DRAIN_CLOCKS = 2000;
  localparam CFG_TIMEOUT = 60;
  localparam ADM_W = 176;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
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
  wire [7:0] hdr_free;
  wire hdr_res_valid;
  wire [2:0] hdr_res_car;
  wire hdr_res_pass;
  wire [31:0] hdr_res_bits;
  wire [16:0] hdr_res_mc;
  wire hdr_evt_valid;
  wire [2:0] hdr_evt_vno;
  wire [3:0] hdr_evt_code;
  wire hdr_adm_valid;
  wire sch_adm_ready;
  wire [2:0] hdr_adm_car;
  wire [2:0] hdr_adm_vno;
  wire [10:0] hdr_adm_slot;
  wire [2:0] hdr_adm_modcod;
  wire [16:0] hdr_adm_mc;
  wire [15:0] hdr_code_pend;
  wire [32:0] hdr_adm_dir;
  wire [31:0] hdr_adm_timing;
  wire [1:0] hdr_adm_sfn;
  wire [47:0] hdr_adm_sftime;
  wire [23:0] hdr_adm_freq;
  logic [32:0] dir_entry[16];
  wire [16*33-1:0] ldpc_dir;
  logic [2:0] cfg_hdr_dmax = '0;
  logic [13:0] cfg_addr = '0;
  logic [31:0] cfg_wdata = '0;
  logic cfg_write = 1'b0;
  logic cfg_hdr_valid = 1'b0;
  wire hdr_cfg_ready;
  wire [31:0] hdr_cfg_rdata;
  wire hdr_cfg_err;

  genvar g;
  generate
    for (g = 0; g < 16; g++) begin : g_dir
      assign ldpc_dir[g*33+:33] = dir_entry[g];
    end
  endgenerate

  dbd_hdr dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lre_sym_valid (lre_sym_valid),
      .lre_sym_car   (lre_sym_car),
      .lre_sym_kind  (lre_sym_kind),
      .lre_sym_last  (lre_sym_last),
      .lre_sym_i     (lre_sym_i),
      .lre_sym_q     (lre_sym_q),
      .lre_est_valid (lre_est_valid),
      .lre_est_car   (lre_est_car),
      .lre_est_freq  (lre_est_freq),
      .det_bst_valid (det_bst_valid),
      .det_bst_car   (det_bst_car),
      .det_bst_vno   (det_bst_vno),
      .det_bst_slot  (det_bst_slot),
      .det_bst_len   (det_bst_len),
      .det_bst_mcmask(det_bst_mcmask),
      .det_bst_l0    (det_bst_l0),
      .det_bst_timing(det_bst_timing),
      .det_bst_sfn   (det_bst_sfn),
      .det_bst_sftime(det_bst_sftime),
      .hdr_free      (hdr_free),
      .hdr_res_valid (hdr_res_valid),
      .hdr_res_car   (hdr_res_car),
      .hdr_res_pass  (hdr_res_pass),
      .hdr_res_bits  (hdr_res_bits),
      .hdr_res_mc    (hdr_res_mc),
      .hdr_evt_valid (hdr_evt_valid),
      .hdr_evt_vno   (hdr_evt_vno),
      .hdr_evt_code  (hdr_evt_code),
      .hdr_adm_valid (hdr_adm_valid),
      .sch_adm_ready (sch_adm_ready),
      .hdr_adm_car   (hdr_adm_car),
      .hdr_adm_vno   (hdr_adm_vno),
      .hdr_adm_slot  (hdr_adm_slot),
      .hdr_adm_modcod(hdr_adm_modcod),
      .hdr_adm_mc    (hdr_adm_mc),
      .hdr_code_pend (hdr_code_pend),
      .hdr_adm_dir   (hdr_adm_dir),
      .hdr_adm_timing(hdr_adm_timing),
      .hdr_adm_sfn   (hdr_adm_sfn),
      .hdr_adm_sftime(hdr_adm_sftime),
      .hdr_adm_freq  (hdr_adm_freq),
      .ldpc_dir      (ldpc_dir),
      .cfg_hdr_dmax  (cfg_hdr_dmax),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_write     (cfg_write),
      .cfg_hdr_valid (cfg_hdr_valid),
      .hdr_cfg_ready (hdr_cfg_ready),
      .hdr_cfg_rdata (hdr_cfg_rdata),
      .hdr_cfg_err   (hdr_cfg_err)
  );

  always #(CLK_HALF) clk = ~clk;

  // VECTORS
  typedef struct {
    byte op;
    logic [63:0] f[9];
  } line_t;

  line_t stim[$];
  logic [3+1+32+17-1:0] res_expect[$];
  logic [6:0] evt_expect[$];
  logic [ADM_W-1:0] adm_expect[$];
  int errors = 0;
  int res_total, evt_total, adm_total;
  int headers = 0;  // bursts of the stimulus

  function automatic string vector_path(string name);
    string dir;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    return {dir, "/", name};
  endfunction

  function automatic int open_or_fail(string name);
    int fd;
    fd = $fopen(vector_path(name), "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", name);
      $finish;
    end
    return fd;
  endfunction

  // Hex fields of a line, up to ten; a token that is not hex ends the count.
  function automatic int hex_fields(input string text, ref logic [63:0] f[10]);
    int count = 0;
    int start = -1;
    for (int k = 0; k <= text.len(); k++) begin
      bit blank = (k == text.len()) || text[k] == " " || text[k] == "\n" || text[k] == "\r";
      if (!blank && start < 0) start = k;
      if (blank && start >= 0) begin
        logic [63:0] value;
        if (count >= 10 || $sscanf(text.substr(start, k - 1), "%h", value) != 1) return -1;
        f[count++] = value;
        start = -1;
      end
    end
    return count;
  endfunction

  function automatic int op_fields(input byte op);
    case (op)
      "T", "R": return 3;
      "M", "W", "A": return 1;
      "L", "F": return 2;
      "S": return 6;
      "B": return 9;
      default: return -2;
    endcase
  endfunction

  task automatic bad_line(input string what, input string line);
    $display("ERROR unreadable %s line: %s", what, line);
    errors++;
  endtask

  task automatic load_vectors();
    int fd;
    string line;
    line_t entry;
    logic [63:0] f[10];
    int fields;
    fd = open_or_fail("hdr_stim.txt");
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      entry.op = line[0];
      foreach (f[n]) f[n] = '0;
      // every field of the operation must be there and read as hex
      fields = hex_fields(line.substr(1, line.len() - 1), f);
      if (fields != op_fields(entry.op)) begin
        $display("ERROR stimulus line with %0d fields, %0d expected: %s", fields, op_fields(entry.op), line);
        errors++;
      end
      for (int n = 0; n < 9; n++) entry.f[n] = f[n];
      stim.push_back(entry);
      if (entry.op == "B") headers++;
    end
    $fclose(fd);

    fd = open_or_fail("hdr_res.txt");
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(line, "%h %h %h %h", f[0], f[1], f[2], f[3]);
      if (fields != 4) bad_line("result", line);
      res_expect.push_back({f[0][2:0], f[1][0], f[2][31:0], f[3][16:0]});
    end
    $fclose(fd);

    fd = open_or_fail("hdr_evt.txt");
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(line, "%h %h", f[0], f[1]);
      if (fields != 2) bad_line("event", line);
      evt_expect.push_back({f[0][2:0], f[1][3:0]});
    end
    $fclose(fd);

    fd = open_or_fail("hdr_adm.txt");
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(
          line,
          "%h %h %h %h %h %h %h %h %h %h",
          f[0],
          f[1],
          f[2],
          f[3],
          f[4],
          f[5],
          f[6],
          f[7],
          f[8],
          f[9]
      );
      if (fields != 10) bad_line("admission", line);
      adm_expect.push_back({
                           f[0][2:0],
                           f[1][2:0],
                           f[2][10:0],
                           f[3][2:0],
                           f[4][16:0],
                           f[5][32:0],
                           f[6][31:0],
                           f[7][1:0],
                           f[8][47:0],
                           f[9][23:0]
                           });
    end
    $fclose(fd);
    res_total = res_expect.size();
    evt_total = evt_expect.size();
    adm_total = adm_expect.size();
    $display("vectors: %0d stimulus, %0d headers, %0d results, %0d events, %0d admissions", stim.size(),
             headers, res_total, evt_total, adm_total);
  endtask

  // ADMISSION RESPONDER
  int adm_delay = 0;
  int adm_wait = 0;

  assign sch_adm_ready = hdr_adm_valid && (adm_wait >= adm_delay);

  always @(posedge clk) begin
    if (!hdr_adm_valid || sch_adm_ready) adm_wait <= 0;
    else adm_wait <= adm_wait + 1;
  end

  // MONITORS
  longint cycle = 0;
  int res_seen = 0;
  int evt_seen = 0;
  int adm_seen = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n && hdr_res_valid) begin
      if (res_expect.size() == 0) begin
        $display("ERROR unexpected result car %0d", hdr_res_car);
        errors++;
      end else if ({hdr_res_car, hdr_res_pass, hdr_res_bits, hdr_res_mc} !== res_expect[0]) begin
        $display("ERROR result %0d: got %h expected %h", res_seen, {
                 hdr_res_car, hdr_res_pass, hdr_res_bits, hdr_res_mc}, res_expect[0]);
        errors++;
      end
      if (res_expect.size() != 0) void'(res_expect.pop_front());
      res_seen++;
    end
    if (rst_n && hdr_evt_valid) begin
      if (evt_expect.size() == 0) begin
        $display("ERROR unexpected event vno %0d code %0d", hdr_evt_vno, hdr_evt_code);
        errors++;
      end else if ({hdr_evt_vno, hdr_evt_code} !== evt_expect[0]) begin
        $display("ERROR event %0d: got %h expected %h", evt_seen, {hdr_evt_vno, hdr_evt_code},
                 evt_expect[0]);
        errors++;
      end
      if (evt_expect.size() != 0) void'(evt_expect.pop_front());
      evt_seen++;
    end
    if (rst_n && hdr_adm_valid && sch_adm_ready) begin
      if (adm_expect.size() == 0) begin
        $display("ERROR unexpected admission car %0d", hdr_adm_car);
        errors++;
      end else if ({hdr_adm_car, hdr_adm_vno, hdr_adm_slot, hdr_adm_modcod, hdr_adm_mc, hdr_adm_dir,
                    hdr_adm_timing, hdr_adm_sfn, hdr_adm_sftime, hdr_adm_freq} !== adm_expect[0]) begin
        $display("ERROR admission %0d: got %h expected %h", adm_seen, {
                 hdr_adm_car, hdr_adm_vno, hdr_adm_slot, hdr_adm_modcod, hdr_adm_mc, hdr_adm_dir,
                 hdr_adm_timing, hdr_adm_sfn, hdr_adm_sftime, hdr_adm_freq}, adm_expect[0]);
        errors++;
      end
      if (adm_expect.size() != 0) void'(adm_expect.pop_front());
      adm_seen++;
    end
  end

  // DRIVER
  // Every valid is written once per clock, so a pulse never depends on the order of two writes.
  task automatic drive_clock(bit sym, bit est, bit bst);
    @(posedge clk);
    lre_sym_valid <= sym;
    lre_est_valid <= est;
    det_bst_valid <= bst;
  endtask

  task automatic idle_clock();
    drive_clock(1'b0, 1'b0, 1'b0);
  endtask

  task automatic config_access(logic write, logic [13:0] addr, logic [31:0] data,
                               logic [31:0] rdata_expect, logic err_expect);
    int waited = 0;
    idle_clock();
    cfg_addr      <= addr;
    cfg_wdata     <= write ? data : '0;
    cfg_write     <= write;
    cfg_hdr_valid <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (!hdr_cfg_ready && waited < CFG_TIMEOUT);
    cfg_hdr_valid <= 1'b0;
    if (!hdr_cfg_ready) begin
      $display("ERROR configuration access to %h not answered", addr);
      errors++;
    end else if (hdr_cfg_err !== err_expect || (!write && hdr_cfg_rdata !== rdata_expect)) begin
      $display("ERROR configuration %s %h: got data %h err %b, expected data %h err %b",
               write ? "write" : "read", addr, hdr_cfg_rdata, hdr_cfg_err, rdata_expect,
               err_expect);
      errors++;
    end
  endtask

  task automatic drive_stimulus();
    foreach (stim[n]) begin
      case (stim[n].op)
        "T": config_access(1'b1, stim[n].f[0][13:0], stim[n].f[1][31:0], '0, stim[n].f[2][0]);
        "R": config_access(1'b0, stim[n].f[0][13:0], '0, stim[n].f[1][31:0], stim[n].f[2][0]);
        "M": begin
          idle_clock();
          cfg_hdr_dmax <= stim[n].f[0][2:0];
        end
        "L": begin
          idle_clock();
          dir_entry[stim[n].f[0][3:0]] <= stim[n].f[1][32:0];
        end
        "B": begin
          idle_clock();
          while (!hdr_free[stim[n].f[0][2:0]]) idle_clock();
          drive_clock(1'b0, 1'b0, 1'b1);
          det_bst_car    <= stim[n].f[0][2:0];
          det_bst_vno    <= stim[n].f[1][2:0];
          det_bst_slot   <= stim[n].f[2][10:0];
          det_bst_len    <= stim[n].f[3][15:0];
          det_bst_mcmask <= stim[n].f[4][7:0];
          det_bst_l0     <= stim[n].f[5][6:0];
          det_bst_timing <= stim[n].f[6][31:0];
          det_bst_sfn    <= stim[n].f[7][1:0];
          det_bst_sftime <= stim[n].f[8][47:0];
        end
        "F": begin
          drive_clock(1'b0, 1'b1, 1'b0);
          lre_est_car  <= stim[n].f[0][2:0];
          lre_est_freq <= stim[n].f[1][23:0];
        end
        "S": begin
          drive_clock(1'b1, 1'b0, 1'b0);
          lre_sym_car  <= stim[n].f[0][2:0];
          lre_sym_kind <= stim[n].f[1][1:0];
          lre_sym_last <= stim[n].f[2][0];
          lre_sym_i    <= stim[n].f[3][15:0];
          lre_sym_q    <= stim[n].f[4][15:0];
        end
        "W": repeat (int'(stim[n].f[0])) idle_clock();
        "A": begin
          idle_clock();
          adm_delay <= int'(stim[n].f[0]);
        end
        default: begin
          $display("ERROR unknown stimulus operation %c", stim[n].op);
          errors++;
        end
      endcase
    end
    idle_clock();
  endtask

  // WATCHDOG
  initial begin
    longint limit;
    wait (stim.size() > 0);
    limit = 64'(stim.size()) * 200 + 100000;
    while (cycle < limit) @(posedge clk);
    $display("FAIL watchdog expired at cycle %0d", cycle);
    $finish;
  end

  // SEQUENCE
  initial begin
    int idle;
    foreach (dir_entry[n]) dir_entry[n] = '0;
    load_vectors();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    drive_stimulus();
    idle = 0;
    while (idle < DRAIN_CLOCKS && (res_seen < res_total || evt_seen < evt_total || adm_seen < adm_total)) begin
      @(posedge clk);
      idle++;
    end
    repeat (200) @(posedge clk);

    if (res_seen != res_total || evt_seen != evt_total || adm_seen != adm_total) begin
      $display("ERROR seen %0d/%0d results, %0d/%0d events, %0d/%0d admissions", res_seen,
               res_total, evt_seen, evt_total, adm_seen, adm_total);
      errors++;
    end
    // A case that expects nothing on a port compares nothing there, so each port needs traffic.
    if (headers == 0 || res_total == 0) begin
      $display("ERROR empty vector set: %0d headers, %0d results", headers, res_total);
      errors++;
    end
    if (evt_total == 0) begin
      $display("ERROR no drop event expected, so the event port is not compared");
      errors++;
    end
    if (headers != 0 && adm_total == 0) begin
      $display("ERROR %0d headers and no admission expected, so the admission port is not compared", headers);
      errors++;
    end
    // every decided header ends once, as a drop event or as an admission
    if (evt_total + adm_total != res_total) begin
      $display("ERROR %0d results expected against %0d events and %0d admissions", res_total, evt_total,
               adm_total);
      errors++;
    end
    if (errors == 0)
      $display("PASS hdr: %0d results, %0d events, %0d admissions", res_seen, evt_seen, adm_seen);
    else $display("FAIL hdr: %0d errors", errors);
    $finish;
  end

endmodule
