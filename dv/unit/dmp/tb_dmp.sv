module tb_dmp;

  `include "dbd_defs.vh"

  localparam int WATCHDOG = 2_000_000;
  localparam int DRAIN = 20_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic trk_seg_valid = 1'b0;
  logic [2:0] trk_seg_car = '0;
  logic trk_seg_first = 1'b0;
  logic trk_seg_last = 1'b0;
  logic [15:0] trk_seg_i = '0;
  logic [15:0] trk_seg_q = '0;
  logic [16:0] trk_seg_mc = '0;
  logic [15:0] trk_seg_scale = '0;
  logic dmp_seg_ready;
  logic trk_bend_valid = 1'b0;
  logic [2:0] trk_bend_car = '0;
  logic [1:0] trk_bend_code = '0;
  logic [15:0] trk_bend_esno = '0;
  logic sch_adm_valid = 1'b0;
  logic [2:0] sch_adm_car = '0;
  logic sch_adm_grant = 1'b0;
  logic [6:0] sch_adm_desc = '0;
  logic dmp_wr_req;
  logic sch_dmp_gnt;
  logic [6:0] dmp_wr_desc;
  logic [6:0] dmp_wr_word;
  logic [383:0] dmp_wr_data;
  logic dmp_end_valid;
  logic [6:0] dmp_end_desc;
  logic [1:0] dmp_end_code;
  logic [15:0] dmp_end_esno;

  dbd_dmp u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .trk_seg_valid(trk_seg_valid),
      .trk_seg_car(trk_seg_car),
      .trk_seg_first(trk_seg_first),
      .trk_seg_last(trk_seg_last),
      .trk_seg_i(trk_seg_i),
      .trk_seg_q(trk_seg_q),
      .trk_seg_mc(trk_seg_mc),
      .trk_seg_scale(trk_seg_scale),
      .dmp_seg_ready(dmp_seg_ready),
      .trk_bend_valid(trk_bend_valid),
      .trk_bend_car(trk_bend_car),
      .trk_bend_code(trk_bend_code),
      .trk_bend_esno(trk_bend_esno),
      .sch_adm_valid(sch_adm_valid),
      .sch_adm_car(sch_adm_car),
      .sch_adm_grant(sch_adm_grant),
      .sch_adm_desc(sch_adm_desc),
      .dmp_wr_req(dmp_wr_req),
      .sch_dmp_gnt(sch_dmp_gnt),
      .dmp_wr_desc(dmp_wr_desc),
      .dmp_wr_word(dmp_wr_word),
      .dmp_wr_data(dmp_wr_data),
      .dmp_end_valid(dmp_end_valid),
      .dmp_end_desc(dmp_end_desc),
      .dmp_end_code(dmp_end_code),
      .dmp_end_esno(dmp_end_esno)
  );

  // EXPECTED RESULTS PER DESCRIPTOR
  typedef struct {
    logic [6:0]   word;
    logic         opt;
    logic [383:0] data;
  } write_t;
  typedef logic [17:0] end_t;
  write_t write_expect[128][$];
  end_t end_expect[128][$];
  int errors = 0;
  int writes_seen = 0;
  int ends_seen = 0;
  int gnt_pct = 100;
  logic gnt_roll = 1'b1;
  string dir;

  assign sch_dmp_gnt = dmp_wr_req && gnt_roll;

  `include "dbd_vector_lines.svh"

  task automatic load_expected();
    int fd;
    string line;
    int desc, word, opt, code, esno;
    logic [383:0] data;
    fd = $fopen({dir, "/dmp_wr.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open dmp_wr.txt");
    while ($fgets(
        line, fd
    )) begin
      write_t entry;
      if (skip_line(line)) continue;
      need_fields($sscanf(line, "%h %h %h %h", desc, word, opt, data), 4, line);
      entry.word = word[6:0];
      entry.opt  = opt[0];
      entry.data = data;
      write_expect[desc].push_back(entry);
    end
    $fclose(fd);
    fd = $fopen({dir, "/dmp_end.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open dmp_end.txt");
    while ($fgets(
        line, fd
    )) begin
      if (skip_line(line)) continue;
      need_fields($sscanf(line, "%h %h %h", desc, code, esno), 3, line);
      end_expect[desc].push_back({code[1:0], esno[15:0]});
    end
    $fclose(fd);
  endtask

  // MONITORS
  always @(negedge clk) begin
    gnt_roll <= ($urandom_range(99) < gnt_pct);
  end

  always @(posedge clk) begin
    if (rst_n && dmp_wr_req && sch_dmp_gnt) begin
      write_t want;
      writes_seen++;
      if (write_expect[dmp_wr_desc].size() == 0) begin
        $display("ERROR unexpected write desc %0d word %0d", dmp_wr_desc, dmp_wr_word);
        errors++;
      end else begin
        want = write_expect[dmp_wr_desc].pop_front();
        if (want.word !== dmp_wr_word || want.data !== dmp_wr_data) begin
          $display("ERROR desc %0d write got word %0d data %h want word %0d data %h", dmp_wr_desc,
                   dmp_wr_word, dmp_wr_data, want.word, want.data);
          errors++;
        end
      end
    end
    if (rst_n && dmp_end_valid) begin
      end_t want;
      ends_seen++;
      while (write_expect[dmp_end_desc].size() != 0 && write_expect[dmp_end_desc][0].opt) begin
        void'(write_expect[dmp_end_desc].pop_front());
      end
      if (end_expect[dmp_end_desc].size() == 0) begin
        $display("ERROR unexpected end desc %0d", dmp_end_desc);
        errors++;
      end else begin
        want = end_expect[dmp_end_desc].pop_front();
        if (want !== {dmp_end_code, dmp_end_esno}) begin
          $display("ERROR desc %0d end got %h want %h (code esno)", dmp_end_desc, {
                   dmp_end_code, dmp_end_esno}, want);
          errors++;
        end
      end
    end
  end

  // STIMULUS
  task automatic quiet();
    trk_seg_valid  <= 1'b0;
    trk_bend_valid <= 1'b0;
    sch_adm_valid  <= 1'b0;
  endtask

  task automatic run_stimulus();
    int fd;
    string line;
    byte op;
    int car, first, last, i, q, mc, scale, grant, desc, code, esno, n;
    fd = $fopen({dir, "/dmp_stim.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open dmp_stim.txt");
    while ($fgets(
        line, fd
    )) begin
      if (skip_line(line)) continue;
      op = line.getc(0);
      case (op)
        "S": begin
          need_fields($sscanf(line.substr(2, line.len() - 1), "%h %h %h %h %h %h %h", car, first, last, i, q, mc, scale),
                      7, line);
          @(negedge clk);
          if (first) begin
            while (!dmp_seg_ready) begin
              quiet();
              @(negedge clk);
            end
          end
          quiet();
          trk_seg_valid <= 1'b1;
          trk_seg_car <= car[2:0];
          trk_seg_first <= first[0];
          trk_seg_last <= last[0];
          trk_seg_i <= i[15:0];
          trk_seg_q <= q[15:0];
          trk_seg_mc <= mc[16:0];
          trk_seg_scale <= scale[15:0];
        end
        "A": begin
          need_fields($sscanf(line.substr(2, line.len() - 1), "%h %h %h", car, grant, desc), 3, line);
          @(negedge clk);
          quiet();
          sch_adm_valid <= 1'b1;
          sch_adm_car   <= car[2:0];
          sch_adm_grant <= grant[0];
          sch_adm_desc  <= desc[6:0];
        end
        "E": begin
          need_fields($sscanf(line.substr(2, line.len() - 1), "%h %h %h", car, code, esno), 3, line);
          @(negedge clk);
          quiet();
          trk_bend_valid <= 1'b1;
          trk_bend_car   <= car[2:0];
          trk_bend_code  <= code[1:0];
          trk_bend_esno  <= esno[15:0];
        end
        "W": begin
          need_fields($sscanf(line.substr(2, line.len() - 1), "%h", n), 1, line);
          repeat (n) begin
            @(negedge clk);
            quiet();
          end
        end
        "G": begin
          need_fields($sscanf(line.substr(2, line.len() - 1), "%h", n), 1, line);
          gnt_pct = n;
        end
        default: begin
          $display("ERROR unknown stimulus line: %s", line);
          errors++;
        end
      endcase
    end
    @(negedge clk);
    quiet();
    $fclose(fd);
  endtask

  function automatic int pending();
    int total = 0;
    for (int d = 0; d < 128; d++) total += write_expect[d].size() + end_expect[d].size();
    return total;
  endfunction

  initial begin
    int waited;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    load_expected();
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    repeat (3) @(negedge clk);
    run_stimulus();
    gnt_pct = 100;
    waited  = 0;
    while ((pending() != 0) && (waited < DRAIN)) begin
      @(negedge clk);
      waited++;
    end
    repeat (100) @(negedge clk);
    for (int d = 0; d < 128; d++) begin
      if (write_expect[d].size() != 0 || end_expect[d].size() != 0) begin
        $display("ERROR desc %0d: %0d writes and %0d ends never came", d, write_expect[d].size(),
                 end_expect[d].size());
        errors++;
      end
    end
    if (writes_seen == 0 && ends_seen == 0) begin
      $display("ERROR no output transaction was checked");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS dmp: %0d writes, %0d ends checked", writes_seen, ends_seen);
    end else begin
      $display("FAIL dmp: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("FAIL dmp: watchdog expired");
    $finish;
  end

endmodule
