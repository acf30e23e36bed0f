// Unit testbench of dbd_lre, driven from the reference model's vector files.

module tb_lre;

  `include "dbd_defs.vh"

  localparam CLK_HALF = 5;
  localparam PRE_CREDITS = 2;
  localparam EST_LIMIT = 600;
  localparam DRAIN_CLOCKS = 4000;

  typedef struct packed {
    logic [15:0] gap;
    logic [2:0]  car;
    logic [1:0]  kind;
    logic        last;
    logic [15:0] i;
    logic [15:0] q;
    logic [1:0]  tag;
  } stim_t;

  typedef struct packed {
    logic [2:0]  car;
    logic [1:0]  kind;
    logic        last;
    logic [15:0] i;
    logic [15:0] q;
    logic [1:0]  tag;
  } sym_t;

  typedef struct packed {
    logic [2:0]  car;
    logic [23:0] freq;
    logic [15:0] phase;
  } est_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic det_sym_valid = 1'b0;
  logic [2:0] det_sym_car = '0;
  logic [1:0] det_sym_kind = '0;
  logic det_sym_last = 1'b0;
  logic [15:0] det_sym_i = '0;
  logic [15:0] det_sym_q = '0;
  logic [1:0] det_sym_tag = '0;
  wire lre_pre_cred;
  wire lre_est_valid;
  wire [2:0] lre_est_car;
  wire [23:0] lre_est_freq;
  wire [15:0] lre_est_phase;
  wire lre_sym_valid;
  wire [2:0] lre_sym_car;
  wire [1:0] lre_sym_kind;
  wire lre_sym_last;
  wire [15:0] lre_sym_i;
  wire [15:0] lre_sym_q;
  wire [1:0] lre_sym_tag;

  dbd_lre dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .det_sym_valid(det_sym_valid),
      .det_sym_car  (det_sym_car),
      .det_sym_kind (det_sym_kind),
      .det_sym_last (det_sym_last),
      .det_sym_i    (det_sym_i),
      .det_sym_q    (det_sym_q),
      .det_sym_tag  (det_sym_tag),
      .lre_pre_cred (lre_pre_cred),
      .lre_est_valid(lre_est_valid),
      .lre_est_car  (lre_est_car),
      .lre_est_freq (lre_est_freq),
      .lre_est_phase(lre_est_phase),
      .lre_sym_valid(lre_sym_valid),
      .lre_sym_car  (lre_sym_car),
      .lre_sym_kind (lre_sym_kind),
      .lre_sym_last (lre_sym_last),
      .lre_sym_i    (lre_sym_i),
      .lre_sym_q    (lre_sym_q),
      .lre_sym_tag  (lre_sym_tag)
  );

  always #(CLK_HALF) clk = ~clk;

  // VECTORS
  stim_t stim[$];
  est_t est_expect[$];
  sym_t out_expect[DBD_NCAR][$];
  int errors = 0;
  int out_total = 0;

  function automatic string vector_path(string name);
    string dir;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    return {dir, "/", name};
  endfunction

  task automatic load_vectors();
    int fd;
    string line;
    int fields;
    logic [31:0] f[7];
    fd = $fopen(vector_path("lre_stim.txt"), "r");
    if (fd == 0) begin
      $display("FAIL cannot open lre_stim.txt");
      $finish;
    end
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(line, "%h %h %h %h %h %h %h", f[0], f[1], f[2], f[3], f[4], f[5], f[6]);
      if (fields != 7) begin
        $display("FAIL bad stimulus line: %s", line);
        $finish;
      end
      stim.push_back('{f[0][15:0], f[1][2:0], f[2][1:0], f[3][0], f[4][15:0], f[5][15:0], f[6][1:0]
                     });
    end
    $fclose(fd);

    fd = $fopen(vector_path("lre_est.txt"), "r");
    if (fd == 0) begin
      $display("FAIL cannot open lre_est.txt");
      $finish;
    end
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(line, "%h %h %h", f[0], f[1], f[2]);
      if (fields != 3) begin
        $display("FAIL bad estimate line: %s", line);
        $finish;
      end
      est_expect.push_back('{f[0][2:0], f[1][23:0], f[2][15:0]});
    end
    $fclose(fd);

    fd = $fopen(vector_path("lre_out.txt"), "r");
    if (fd == 0) begin
      $display("FAIL cannot open lre_out.txt");
      $finish;
    end
    while ($fgets(
        line, fd
    )) begin
      if (line.len() < 2 || line[0] == "#") continue;
      fields = $sscanf(line, "%h %h %h %h %h %h", f[0], f[1], f[2], f[3], f[4], f[5]);
      if (fields != 6) begin
        $display("FAIL bad output line: %s", line);
        $finish;
      end
      out_expect[f[0][2:0]].push_back('{f[0][2:0], f[1][1:0], f[2][0], f[3][15:0], f[4][15:0],
                                      f[5][1:0]});
      out_total++;
    end
    $fclose(fd);
    $display("vectors: %0d stimulus, %0d estimates, %0d outputs", stim.size(), est_expect.size(),
             out_total);
  endtask

  // MONITORS
  int credits_back = 0;
  int pre_runs_sent = 0;
  int est_seen[DBD_NCAR];
  int pre_sent[DBD_NCAR];
  int est_index = 0;
  int out_seen = 0;
  longint cycle = 0;
  longint last_pre_cycle[DBD_NCAR];
  bit timed_run[DBD_NCAR];
  int l0_of_run[DBD_NCAR];
  int worst_latency[97];
  bit full_window[DBD_NCAR];
  int full_runs = 0;
  int latency_measured = 0;  // estimates whose latency was timed against EST_LIMIT

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n && lre_pre_cred) credits_back <= credits_back + 1;
  end

  always @(posedge clk) begin
    if (rst_n && lre_est_valid) begin
      if (est_index >= est_expect.size()) begin
        $display("ERROR unexpected estimate car %0d", lre_est_car);
        errors++;
      end else if (lre_est_car !== est_expect[est_index].car || lre_est_freq !== est_expect[est_index].freq
                   || lre_est_phase !== est_expect[est_index].phase) begin
        $display(
            "ERROR estimate %0d: got car %0d freq %h phase %h, expected car %0d freq %h phase %h",
            est_index, lre_est_car, lre_est_freq, lre_est_phase, est_expect[est_index].car,
            est_expect[est_index].freq, est_expect[est_index].phase);
        errors++;
      end
      if (timed_run[lre_est_car]) begin
        latency_measured++;
        if (cycle - last_pre_cycle[lre_est_car] > worst_latency[l0_of_run[lre_est_car]])
          worst_latency[l0_of_run[lre_est_car]] = int'(cycle - last_pre_cycle[lre_est_car]);
        if (full_window[lre_est_car]) full_runs++;
      end
      est_index++;
      est_seen[lre_est_car]++;
    end
  end

  always @(posedge clk) begin
    sym_t got;
    sym_t want;
    if (rst_n && lre_sym_valid) begin
      got = '{lre_sym_car, lre_sym_kind, lre_sym_last, lre_sym_i, lre_sym_q, lre_sym_tag};
      if (out_expect[lre_sym_car].size() == 0) begin
        $display("ERROR unexpected output %p", got);
        errors++;
      end else begin
        want = out_expect[lre_sym_car].pop_front();
        if (got !== want) begin
          $display("ERROR car %0d output %0d: got %p expected %p", lre_sym_car, out_seen, got,
                   want);
          errors++;
        end
      end
      out_seen++;
    end
  end

  // An estimate counts as made under a full stream when det_sym_valid stayed high from the last
  // PRE symbol of its run to lre_est_valid.
  always @(posedge clk) begin
    if (rst_n && !det_sym_valid) begin
      foreach (full_window[c]) full_window[c] <= 1'b0;
    end
  end

  // DRIVER
  task automatic idle_clock();
    @(posedge clk);
    det_sym_valid <= 1'b0;
  endtask

  task automatic drive_stimulus();
    bit in_run = 1'b0;
    int run_length = 0;
    foreach (stim[n]) begin
      repeat (stim[n].gap) idle_clock();
      if (stim[n].kind == DBD_KIND_PRE && !in_run) begin
        while (PRE_CREDITS + credits_back - pre_runs_sent <= 0) idle_clock();
        pre_runs_sent++;
        in_run = 1'b1;
        run_length = 0;
      end
      if (stim[n].kind == DBD_KIND_HDR) begin
        while (est_seen[stim[n].car] < pre_sent[stim[n].car]) idle_clock();
      end
      @(posedge clk);
      det_sym_valid <= 1'b1;
      det_sym_car   <= stim[n].car;
      det_sym_kind  <= stim[n].kind;
      det_sym_last  <= stim[n].last;
      det_sym_i     <= stim[n].i;
      det_sym_q     <= stim[n].q;
      det_sym_tag   <= stim[n].tag;
      if (stim[n].kind == DBD_KIND_PRE) begin
        run_length++;
        if (stim[n].last) begin
          in_run = 1'b0;
          pre_sent[stim[n].car]++;
          // latency is only meaningful when no other preamble is waiting for the engine
          timed_run[stim[n].car] = (est_index == pre_runs_sent - 1);
          last_pre_cycle[stim[n].car] = cycle + 1;
          full_window[stim[n].car] = 1'b1;
          l0_of_run[stim[n].car] = run_length;
        end
      end
    end
    idle_clock();
  endtask

  // WATCHDOG
  initial begin
    longint limit;
    wait (stim.size() > 0);
    limit = 64'(stim.size()) * 40 + 200000;
    while (cycle < limit) @(posedge clk);
    $display("FAIL watchdog expired at cycle %0d", cycle);
    $finish;
  end

  // SEQUENCE
  initial begin
    int idle;
    int full_needed;
    load_vectors();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    drive_stimulus();
    idle = 0;
    while (idle < DRAIN_CLOCKS && (out_seen < out_total || est_index < est_expect.size())) begin
      @(posedge clk);
      idle++;
    end
    repeat (20) @(posedge clk);

    if (out_seen != out_total) begin
      $display("ERROR %0d outputs seen, %0d expected", out_seen, out_total);
      errors++;
    end
    if (est_index != est_expect.size()) begin
      $display("ERROR %0d estimates seen, %0d expected", est_index, est_expect.size());
      errors++;
    end
    if (credits_back != pre_runs_sent) begin
      $display("ERROR %0d credits returned for %0d preambles", credits_back, pre_runs_sent);
      errors++;
    end
    foreach (worst_latency[l0]) begin
      if (worst_latency[l0] > 0) begin
        $display("estimate latency L0 = %0d: %0d clocks", l0, worst_latency[l0]);
        if (worst_latency[l0] >= EST_LIMIT) begin
          $display("ERROR estimate latency over %0d clocks", EST_LIMIT);
          errors++;
        end
      end
    end
    // the latency bound is put to the test only by estimates made with no other preamble waiting
    $display("estimates with a timed latency: %0d", latency_measured);
    if (latency_measured == 0) begin
      $display("ERROR no estimate latency measured, so the %0d-clock bound is not checked", EST_LIMIT);
      errors++;
    end
    if ($value$plusargs("full_runs=%d", full_needed)) begin
      $display("estimates under a full stream: %0d, %0d required", full_runs, full_needed);
      if (full_runs < full_needed) begin
        $display("ERROR too few estimates made under a full stream");
        errors++;
      end
    end
    if (est_expect.size() == 0 || out_total == 0) begin
      $display("ERROR empty vector set");
      errors++;
    end
    if (errors == 0) $display("PASS lre: %0d estimates, %0d symbols", est_index, out_seen);
    else $display("FAIL lre: %0d errors", errors);
    $finish;
  end

endmodule
