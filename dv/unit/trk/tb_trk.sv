module tb_trk;

  `include "dbd_defs.vh"

  localparam int CREDITS = 136;
  localparam int WATCHDOG = 2_000_000;
  localparam int DRAIN = 20_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic lre_sym_valid = 1'b0;
  logic [2:0] lre_sym_car = '0;
  logic [1:0] lre_sym_kind = '0;
  logic lre_sym_last = 1'b0;
  logic [15:0] lre_sym_i = '0;
  logic [15:0] lre_sym_q = '0;
  logic [1:0] lre_sym_tag = '0;
  logic hdr_res_valid = 1'b0;
  logic [2:0] hdr_res_car = '0;
  logic hdr_res_pass = 1'b0;
  logic [31:0] hdr_res_bits = '0;
  logic [16:0] hdr_res_mc = '0;
  logic trk_cred_valid;
  logic [2:0] trk_cred_car;
  logic dmp_seg_ready = 1'b0;
  logic trk_seg_valid;
  logic [2:0] trk_seg_car;
  logic trk_seg_first;
  logic trk_seg_last;
  logic [15:0] trk_seg_i;
  logic [15:0] trk_seg_q;
  logic [16:0] trk_seg_mc;
  logic [15:0] trk_seg_scale;
  logic trk_bend_valid;
  logic [2:0] trk_bend_car;
  logic [1:0] trk_bend_code;
  logic [15:0] trk_bend_esno;

  dbd_trk u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .lre_sym_valid(lre_sym_valid),
      .lre_sym_car(lre_sym_car),
      .lre_sym_kind(lre_sym_kind),
      .lre_sym_last(lre_sym_last),
      .lre_sym_i(lre_sym_i),
      .lre_sym_q(lre_sym_q),
      .lre_sym_tag(lre_sym_tag),
      .hdr_res_valid(hdr_res_valid),
      .hdr_res_car(hdr_res_car),
      .hdr_res_pass(hdr_res_pass),
      .hdr_res_bits(hdr_res_bits),
      .hdr_res_mc(hdr_res_mc),
      .trk_cred_valid(trk_cred_valid),
      .trk_cred_car(trk_cred_car),
      .dmp_seg_ready(dmp_seg_ready),
      .trk_seg_valid(trk_seg_valid),
      .trk_seg_car(trk_seg_car),
      .trk_seg_first(trk_seg_first),
      .trk_seg_last(trk_seg_last),
      .trk_seg_i(trk_seg_i),
      .trk_seg_q(trk_seg_q),
      .trk_seg_mc(trk_seg_mc),
      .trk_seg_scale(trk_seg_scale),
      .trk_bend_valid(trk_bend_valid),
      .trk_bend_car(trk_bend_car),
      .trk_bend_code(trk_bend_code),
      .trk_bend_esno(trk_bend_esno)
  );

  // EXPECTED RESULTS PER CARRIER
  typedef logic [79:0] seg_t;
  typedef logic [20:0] bend_t;
  seg_t seg_expect[8][$];
  bend_t bend_expect[8][$];
  int errors = 0;
  int seg_seen = 0;
  int bend_seen = 0;
  int credits[8];
  int stored_sent[8];
  int credits_back[8];
  int ready_pct = 100;
  string dir;

  `include "dbd_vector_lines.svh"

  task automatic load_expected();
    int fd;
    string line;
    int car, first, last, i, q, mc, scale, code, esno;
    fd = $fopen({dir, "/trk_seg.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open trk_seg.txt");
    while ($fgets(
        line, fd
    )) begin
      if (skip_line(line)) continue;
      need_fields($sscanf(line, "%h %h %h %h %h %h %h", car, first, last, i, q, mc, scale), 7, line);
      seg_expect[car].push_back(
          {car[2:0], first[0], last[0], i[15:0], q[15:0], mc[16:0], scale[15:0], 11'd0});
    end
    $fclose(fd);
    fd = $fopen({dir, "/trk_bend.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open trk_bend.txt");
    while ($fgets(
        line, fd
    )) begin
      if (skip_line(line)) continue;
      need_fields($sscanf(line, "%h %h %h", car, code, esno), 3, line);
      bend_expect[car].push_back({car[2:0], code[1:0], esno[15:0]});
    end
    $fclose(fd);
  endtask

  // SUSTAINED RATE
  // With trk_rate.txt present, the first n segments must start within the given number of clocks.
  int rate_segments = 0;
  int rate_clocks = 0;
  int clock_count = 0;
  int firsts_seen = 0;
  int window_start = 0;
  int window_end = 0;

  task automatic load_rate();
    int fd;
    string line;
    fd = $fopen({dir, "/trk_rate.txt"}, "r");
    if (fd == 0) return;
    while ($fgets(
        line, fd
    )) begin
      if (skip_line(line)) continue;
      need_fields($sscanf(line, "%h %h", rate_segments, rate_clocks), 2, line);
    end
    $fclose(fd);
    // a rate file that names no window would leave the rate check out
    if (rate_segments == 0) begin
      $display("ERROR trk_rate.txt names no segment count");
      errors++;
    end
  endtask

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (rst_n && trk_seg_valid && trk_seg_first) begin
      if (firsts_seen == 0) window_start <= clock_count;
      if (firsts_seen + 1 == rate_segments) window_end <= clock_count;
      firsts_seen <= firsts_seen + 1;
    end
  end

  // MONITORS
  always @(posedge clk) begin
    if (rst_n && trk_cred_valid) begin
      credits[trk_cred_car] <= credits[trk_cred_car] + 1;
      credits_back[trk_cred_car] <= credits_back[trk_cred_car] + 1;
    end
    if (rst_n && trk_seg_valid) begin
      seg_t got;
      seg_t want;
      got = {
        trk_seg_car,
        trk_seg_first,
        trk_seg_last,
        trk_seg_i,
        trk_seg_q,
        trk_seg_mc,
        trk_seg_scale,
        11'd0
      };
      seg_seen++;
      if (seg_expect[trk_seg_car].size() == 0) begin
        $display("ERROR unexpected segment symbol car %0d", trk_seg_car);
        errors++;
      end else begin
        want = seg_expect[trk_seg_car].pop_front();
        if (got !== want) begin
          $display("ERROR car %0d segment symbol got %h want %h (car first last i q mc scale)",
                   trk_seg_car, got[79:11], want[79:11]);
          errors++;
        end
      end
    end
    if (rst_n && trk_bend_valid) begin
      bend_t got;
      bend_t want;
      got = {trk_bend_car, trk_bend_code, trk_bend_esno};
      bend_seen++;
      if (bend_expect[trk_bend_car].size() == 0) begin
        $display("ERROR unexpected burst end car %0d", trk_bend_car);
        errors++;
      end else begin
        want = bend_expect[trk_bend_car].pop_front();
        if (got !== want) begin
          $display("ERROR car %0d burst end got %h want %h (car code esno)", trk_bend_car, got,
                   want);
          errors++;
        end
      end
    end
  end

  always @(negedge clk) begin
    dmp_seg_ready <= ($urandom_range(99) < ready_pct);
  end

  // STIMULUS
  task automatic idle_clock();
    @(negedge clk);
    lre_sym_valid <= 1'b0;
    hdr_res_valid <= 1'b0;
  endtask

  task automatic run_stimulus();
    int fd;
    string line;
    byte op;
    int car, kind, last, i, q, tag, pass, bits, mc, n;
    fd = $fopen({dir, "/trk_stim.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open trk_stim.txt");
    while ($fgets(
        line, fd
    )) begin
      if (skip_line(line)) continue;
      op = line.getc(0);
      case (op)
        "S": begin
          need_fields($sscanf(line.substr(2, line.len() - 1), "%h %h %h %h %h %h", car, kind, last, i, q, tag), 6,
                      line);
          if (kind != DBD_KIND_PRE) begin
            while (credits[car] == 0) idle_clock();
            credits[car] = credits[car] - 1;
            stored_sent[car]++;
          end
          @(negedge clk);
          lre_sym_valid <= 1'b1;
          lre_sym_car <= car[2:0];
          lre_sym_kind <= kind[1:0];
          lre_sym_last <= last[0];
          lre_sym_i <= i[15:0];
          lre_sym_q <= q[15:0];
          lre_sym_tag <= tag[1:0];
          hdr_res_valid <= 1'b0;
        end
        "H": begin
          need_fields($sscanf(line.substr(2, line.len() - 1), "%h %h %h %h", car, pass, bits, mc), 4, line);
          @(negedge clk);
          lre_sym_valid <= 1'b0;
          hdr_res_valid <= 1'b1;
          hdr_res_car <= car[2:0];
          hdr_res_pass <= pass[0];
          hdr_res_bits <= bits;
          hdr_res_mc <= mc[16:0];
        end
        "W": begin
          need_fields($sscanf(line.substr(2, line.len() - 1), "%h", n), 1, line);
          repeat (n) idle_clock();
        end
        "R": begin
          need_fields($sscanf(line.substr(2, line.len() - 1), "%h", n), 1, line);
          ready_pct = n;
        end
        default: begin
          $display("ERROR unknown stimulus line: %s", line);
          errors++;
        end
      endcase
    end
    idle_clock();
    $fclose(fd);
  endtask

  function automatic int pending();
    int total = 0;
    for (int c = 0; c < 8; c++) total += seg_expect[c].size() + bend_expect[c].size();
    return total;
  endfunction

  initial begin
    int waited;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    for (int c = 0; c < 8; c++) begin
      credits[c] = CREDITS;
      stored_sent[c] = 0;
      credits_back[c] = 0;
    end
    load_expected();
    load_rate();
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    repeat (3) @(negedge clk);
    run_stimulus();
    ready_pct = 100;
    waited = 0;
    while ((pending() != 0) && (waited < DRAIN)) begin
      @(negedge clk);
      waited++;
    end
    repeat (200) @(negedge clk);
    for (int c = 0; c < 8; c++) begin
      if (seg_expect[c].size() != 0 || bend_expect[c].size() != 0) begin
        $display("ERROR car %0d: %0d segment symbols and %0d burst ends never came", c,
                 seg_expect[c].size(), bend_expect[c].size());
        errors++;
      end
      if (credits_back[c] != stored_sent[c]) begin
        $display("ERROR car %0d: %0d credits returned for %0d stored symbols", c, credits_back[c],
                 stored_sent[c]);
        errors++;
      end
    end
    if (rate_segments != 0) begin
      if (firsts_seen < rate_segments) begin
        $display("ERROR rate window of %0d segments not reached, %0d seen", rate_segments,
                 firsts_seen);
        errors++;
      end else if (window_end - window_start > rate_clocks) begin
        $display("ERROR %0d segments took %0d clocks, at most %0d allowed", rate_segments,
                 window_end - window_start, rate_clocks);
        errors++;
      end else begin
        $display("rate: %0d segments in %0d clocks", rate_segments, window_end - window_start);
      end
    end
    if (seg_seen == 0 && bend_seen == 0) begin
      $display("ERROR no output transaction was checked");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS trk: %0d segment symbols, %0d burst ends checked", seg_seen, bend_seen);
    end else begin
      $display("FAIL trk: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL trk: watchdog expired");
    $finish;
  end

endmodule
