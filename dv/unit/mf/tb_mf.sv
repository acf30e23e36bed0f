`timescale 1ns / 1ps
module tb_mf;

  localparam NCAR = 8;
  localparam DRAIN_CLOCKS = 2000;
  localparam CFG_TIMEOUT = 60;
  localparam WATCHDOG_CLOCKS = 20_000_000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #6.25 clk = !clk;

  // DUT
  logic [  7:0] ddc_mf_valid = '0;
  logic [127:0] ddc_mf_i = '0;
  logic [127:0] ddc_mf_q = '0;
  logic [  7:0] ddc_mf_sf = '0;
  logic [ 15:0] ddc_mf_sfn = '0;
  logic [  7:0] cfg_car_en = '0;
  logic [ 15:0] cfg_car_rolloff = '0;
  logic [255:0] cfg_car_mfstep = '0;
  logic [ 13:0] cfg_addr = '0;
  logic [ 31:0] cfg_wdata = '0;
  logic         cfg_write = 1'b0;
  logic         cfg_mf_valid = 1'b0;
  wire          mf_cfg_ready;
  wire  [ 31:0] mf_cfg_rdata;
  wire          mf_cfg_err;
  wire          mf_valid;
  wire  [  2:0] mf_car;
  wire  [ 15:0] mf_i;
  wire  [ 15:0] mf_q;
  wire  [ 31:0] mf_count;
  wire          mf_sf;
  wire  [  1:0] mf_sfn;
  wire  [  7:0] mf_ovf;

  dbd_mf u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ddc_mf_valid   (ddc_mf_valid),
      .ddc_mf_i       (ddc_mf_i),
      .ddc_mf_q       (ddc_mf_q),
      .ddc_mf_sf      (ddc_mf_sf),
      .ddc_mf_sfn     (ddc_mf_sfn),
      .cfg_car_en     (cfg_car_en),
      .cfg_car_rolloff(cfg_car_rolloff),
      .cfg_car_mfstep (cfg_car_mfstep),
      .cfg_addr       (cfg_addr),
      .cfg_wdata      (cfg_wdata),
      .cfg_write      (cfg_write),
      .cfg_mf_valid   (cfg_mf_valid),
      .mf_cfg_ready   (mf_cfg_ready),
      .mf_cfg_rdata   (mf_cfg_rdata),
      .mf_cfg_err     (mf_cfg_err),
      .mf_valid       (mf_valid),
      .mf_car         (mf_car),
      .mf_i           (mf_i),
      .mf_q           (mf_q),
      .mf_count       (mf_count),
      .mf_sf          (mf_sf),
      .mf_sfn         (mf_sfn),
      .mf_ovf         (mf_ovf)
  );

  // EXPECTED RESULTS
  typedef struct packed {
    int          epoch;
    logic [15:0] i;
    logic [15:0] q;
    logic [31:0] count;
    logic        sf;
    logic [1:0]  sfn;
    logic        opt;
  } output_t;

  typedef struct packed {
    logic        write;
    logic [13:0] addr;
    logic [31:0] data;
    logic        err;
  } access_t;

  output_t expect_out[NCAR][$];
  int expect_ovf[int];
  access_t accesses[$];
  int epoch[NCAR];
  int matched[NCAR];
  int ovf_seen[NCAR];
  int ovf_checked = 0;
  int accesses_done = 0;
  int errors = 0;
  bit stimulus_done = 1'b0;
  string vectors;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL %0t %s", $time, message);
  endtask

  // Split a line into its hexadecimal fields after the leading letter.
  function automatic void fields(input string line, ref logic [63:0] values[$]);
    int start;
    values.delete();
    start = -1;
    for (int k = 1; k <= line.len(); k++) begin
      bit blank = (k == line.len()) || line[k] == " " || line[k] == "\n" || line[k] == "\r";
      if (!blank && start < 0) start = k;
      if (blank && start >= 0) begin
        string token = line.substr(start, k - 1);
        logic [63:0] value;
        // a token that is not a hex number is left out, so the line fails its field count
        if ($sscanf(token, "%h", value) == 1) values.push_back(value);
        start = -1;
      end
    end
  endfunction

  // Fields each stimulus line must have: an S line has three plus two for every valid carrier.
  function automatic bit fields_ok(input byte kind, input int count);
    case (kind)
      "K": return count == 3;
      "E", "I": return count == 1;
      "W", "R": return count == 3;
      "S": return count >= 3;
      default: return 1'b1;
    endcase
  endfunction

  task automatic load_expect(input string path);
    int fd;
    string line;
    logic [63:0] v[$];
    output_t entry;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      $finish;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2) continue;
      fields(line, v);
      if (line[0] == "O" && v.size() == 8) begin
        entry.epoch = int'(v[1]);
        entry.i = v[2][15:0];
        entry.q = v[3][15:0];
        entry.count = v[4][31:0];
        entry.sf = v[5][0];
        entry.sfn = v[6][1:0];
        entry.opt = v[7][0];
        expect_out[int'(v[0])].push_back(entry);
      end else if (line[0] == "V" && v.size() == 3) begin
        expect_ovf[int'(v[0])*256+int'(v[1])] = int'(v[2]);
      end else begin
        // an output or overflow line with missing fields, or a line of no known kind
        fail({"unreadable expected line: ", line});
      end
    end
    $fclose(fd);
  endtask

  task automatic close_epoch(input int car, input int next_epoch);
    int key;
    while (expect_out[car].size() > 0 && expect_out[car][0].epoch < next_epoch) begin
      if (!expect_out[car][0].opt) begin
        fail(
            $sformatf(
            "carrier %0d epoch %0d: output %0d missing", car, expect_out[car][0].epoch, matched[car]
            ));
      end
      void'(expect_out[car].pop_front());
    end
    if (epoch[car] >= 0) begin
      key = car * 256 + epoch[car];
      if (!expect_ovf.exists(key)) begin
        fail($sformatf("carrier %0d epoch %0d: no overflow count in the vectors", car, epoch[car]));
      end else if (expect_ovf[key] != ovf_seen[car]) begin
        fail($sformatf(
             "carrier %0d epoch %0d: %0d overflow pulses, expected %0d",
             car,
             epoch[car],
             ovf_seen[car],
             expect_ovf[key]
             ));
      end
      ovf_checked++;
    end
    ovf_seen[car] = 0;
  endtask

  // MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NCAR; c++) begin
        if (mf_ovf[c]) ovf_seen[c]++;
      end
      if (mf_valid) begin
        if (expect_out[mf_car].size() == 0 || expect_out[mf_car][0].epoch != epoch[mf_car]) begin
          fail($sformatf(
               "carrier %0d: unexpected output %h %h count %0d", mf_car, mf_i, mf_q, mf_count));
        end else begin
          output_t head;
          head = expect_out[mf_car].pop_front();
          if (head.i !== mf_i || head.q !== mf_q || head.count !== mf_count || head.sf !== mf_sf
              || (head.sf && head.sfn !== mf_sfn)) begin
            fail($sformatf(
                 "carrier %0d epoch %0d output %0d: got %h %h count %0d sf %0d/%0d, expected %h %h count %0d sf %0d/%0d",
                 mf_car,
                 epoch[mf_car],
                 matched[mf_car],
                 mf_i,
                 mf_q,
                 mf_count,
                 mf_sf,
                 mf_sfn,
                 head.i,
                 head.q,
                 head.count,
                 head.sf,
                 head.sfn
                 ));
          end
          matched[mf_car]++;
        end
      end
    end
  end

  // CONFIGURATION BUS DRIVER
  initial begin
    access_t access;
    int wait_clocks;
    @(posedge rst_n);
    forever begin
      @(negedge clk);
      if (accesses.size() == 0) continue;
      access = accesses.pop_front();
      cfg_addr = access.addr;
      cfg_wdata = access.data;
      cfg_write = access.write;
      cfg_mf_valid = 1'b1;
      wait_clocks = 0;
      do begin
        @(posedge clk);
        wait_clocks++;
      end while (!mf_cfg_ready && wait_clocks < CFG_TIMEOUT);
      if (!mf_cfg_ready) begin
        fail($sformatf(
             "configuration access to %h not answered in %0d clocks", access.addr, CFG_TIMEOUT));
      end else begin
        if (mf_cfg_err !== access.err)
          fail($sformatf("access to %h: err %0d, expected %0d", access.addr, mf_cfg_err, access.err
               ));
        if (!access.write && mf_cfg_rdata !== access.data) begin
          fail($sformatf("read of %h: got %h, expected %h", access.addr, mf_cfg_rdata, access.data
               ));
        end
      end
      accesses_done++;
      @(negedge clk);
      cfg_mf_valid = 1'b0;
      cfg_write = 1'b0;
    end
  end

  // STIMULUS
  task automatic run_stimulus(input string path);
    int fd;
    string line;
    logic [63:0] v[$];
    access_t access;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      $finish;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2) continue;
      fields(line, v);
      if (!fields_ok(line[0], v.size())) fail({"unreadable stimulus line: ", line});
      case (line[0])
        "K": begin
          cfg_car_rolloff[v[0]*2+:2]  = v[1][1:0];
          cfg_car_mfstep[v[0]*32+:32] = v[2][31:0];
        end
        "E": begin
          for (int c = 0; c < NCAR; c++) begin
            if (v[0][c] && !cfg_car_en[c]) begin
              close_epoch(c, epoch[c] + 1);
              epoch[c]++;
            end
          end
          cfg_car_en = v[0][7:0];
        end
        "W", "R": begin
          access.write = (line[0] == "W");
          access.addr  = v[0][13:0];
          access.data  = v[1][31:0];
          access.err   = v[2][0];
          accesses.push_back(access);
        end
        "S": begin
          int next = 3;
          if (v.size() != 3 + 2 * $countones(v[0][7:0])) fail({"unreadable stimulus line: ", line});
          ddc_mf_valid = v[0][7:0];
          ddc_mf_sf = v[1][7:0];
          ddc_mf_sfn = v[2][15:0];
          for (int c = 0; c < NCAR; c++) begin
            if (v[0][c]) begin
              ddc_mf_i[c*16+:16] = v[next][15:0];
              ddc_mf_q[c*16+:16] = v[next+1][15:0];
              next += 2;
            end
          end
          @(negedge clk);
        end
        "I": begin
          ddc_mf_valid = '0;
          ddc_mf_sf = '0;
          repeat (int'(v[0])) @(negedge clk);
        end
        default: fail({"unknown stimulus line: ", line});
      endcase
    end
    $fclose(fd);
    ddc_mf_valid = '0;
    ddc_mf_sf = '0;
  endtask

  // WATCHDOG
  int clocks = 0;
  always @(posedge clk) begin
    clocks++;
    if (clocks > WATCHDOG_CLOCKS) begin
      $display("FAIL watchdog expired after %0d clocks", clocks);
      $finish;
    end
  end

  // SEQUENCE
  initial begin
    int total;
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("FAIL no +vectors= folder");
      $finish;
    end
    for (int c = 0; c < NCAR; c++) begin
      epoch[c] = -1;
      matched[c] = 0;
      ovf_seen[c] = 0;
    end
    load_expect({vectors, "/mf_expect.txt"});
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    run_stimulus({vectors, "/mf_stim.txt"});
    repeat (DRAIN_CLOCKS) @(negedge clk);
    if (accesses.size() != 0)
      fail($sformatf("%0d configuration accesses never ran", accesses.size()));
    for (int c = 0; c < NCAR; c++) begin
      if (epoch[c] >= 0) close_epoch(c, epoch[c] + 1);
    end
    total = 0;
    for (int c = 0; c < NCAR; c++) begin
      $display("carrier %0d: %0d outputs matched over %0d epochs", c, matched[c], epoch[c] + 1);
      total += matched[c];
    end
    $display("configuration accesses: %0d, overflow counts checked: %0d", accesses_done,
             ovf_checked);
    if (total == 0) fail("no output was compared");
    if (errors == 0) $display("PASS tb_mf");
    else $display("FAIL tb_mf with %0d errors", errors);
    $finish;
  end

endmodule
