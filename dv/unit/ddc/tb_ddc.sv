`timescale 1ns / 1ps
module tb_ddc;

  localparam NCAR = 8;
  localparam DRAIN_CLOCKS = 2000;
  localparam WATCHDOG_SLACK = 20000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #6.25 clk = !clk;

  // DUT
  logic         adc_valid = 1'b0;
  logic [ 15:0] adc_i = '0;
  logic [ 15:0] adc_q = '0;
  logic [ 47:0] tmr_timestamp = '0;
  logic         tmr_sf_strobe = 1'b0;
  logic [  7:0] cfg_car_en = '0;
  logic [ 23:0] cfg_car_decim = '0;
  logic [255:0] cfg_car_nco = '0;
  wire  [  7:0] ddc_mf_valid;
  wire  [127:0] ddc_mf_i;
  wire  [127:0] ddc_mf_q;
  wire  [  7:0] ddc_mf_sf;
  wire  [ 15:0] ddc_mf_sfn;
  wire          ddc_sf_pulse;
  wire  [  1:0] ddc_sfn;
  wire  [ 47:0] ddc_sf_time;

  dbd_ddc u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_valid    (adc_valid),
      .adc_i        (adc_i),
      .adc_q        (adc_q),
      .tmr_timestamp(tmr_timestamp),
      .tmr_sf_strobe(tmr_sf_strobe),
      .cfg_car_en   (cfg_car_en),
      .cfg_car_decim(cfg_car_decim),
      .cfg_car_nco  (cfg_car_nco),
      .ddc_mf_valid (ddc_mf_valid),
      .ddc_mf_i     (ddc_mf_i),
      .ddc_mf_q     (ddc_mf_q),
      .ddc_mf_sf    (ddc_mf_sf),
      .ddc_mf_sfn   (ddc_mf_sfn),
      .ddc_sf_pulse (ddc_sf_pulse),
      .ddc_sfn      (ddc_sfn),
      .ddc_sf_time  (ddc_sf_time)
  );

  // EXPECTED RESULTS
  typedef struct packed {
    int          epoch;
    logic [15:0] i;
    logic [15:0] q;
    logic        sf;
    logic [1:0]  sfn;
    logic        opt;
  } output_t;

  typedef struct packed {
    logic [1:0]  sfn;
    logic [47:0] time_stamp;
  } strobe_t;

  output_t expect_out[NCAR][$];
  strobe_t expect_strobe[$];
  int epoch[NCAR];
  int matched[NCAR];
  int strobes_matched = 0;
  int errors = 0;
  int stim_clocks = 0;
  string vectors;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("FAIL %0t %s", $time, message);
  endtask

  // A vector line must give all its fields; one that does not is an error, not a line of old values.
  task automatic need_fields(input int got, input int want, input string line);
    if (got != want) fail($sformatf("unreadable vector line (%0d of %0d fields): %s", got < 0 ? 0 : got, want, line));
  endtask

  task automatic load_expect(input string path);
    int fd;
    string line;
    int car, ep, sf, sfn, opt;
    logic [15:0] i, q;
    logic [47:0] stamp;
    output_t entry;
    strobe_t strobe;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      $finish;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2) continue;
      if (line[0] == "O") begin
        need_fields($sscanf(line.substr(2, line.len() - 1), "%h %h %h %h %h %h %h", car, ep, i, q, sf, sfn, opt),
                    7, line);
        entry.epoch = ep;
        entry.i = i;
        entry.q = q;
        entry.sf = sf[0];
        entry.sfn = sfn[1:0];
        entry.opt = opt[0];
        expect_out[car].push_back(entry);
      end else if (line[0] == "F") begin
        need_fields($sscanf(line.substr(2, line.len() - 1), "%h %h", sfn, stamp), 2, line);
        strobe.sfn = sfn[1:0];
        strobe.time_stamp = stamp;
        expect_strobe.push_back(strobe);
      end else begin
        fail({"unknown expected line: ", line});
      end
    end
    $fclose(fd);
  endtask

  // Outputs left over from an ended epoch are allowed only where the model marked them optional.
  task automatic close_epoch(input int car, input int next_epoch);
    while (expect_out[car].size() > 0 && expect_out[car][0].epoch < next_epoch) begin
      if (!expect_out[car][0].opt) begin
        fail(
            $sformatf(
            "carrier %0d epoch %0d: output %0d missing", car, expect_out[car][0].epoch, matched[car]
            ));
      end
      void'(expect_out[car].pop_front());
    end
  endtask

  // MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NCAR; c++) begin
        if (ddc_mf_valid[c]) begin
          if (expect_out[c].size() == 0 || expect_out[c][0].epoch != epoch[c]) begin
            fail($sformatf(
                 "carrier %0d: unexpected output %h %h", c, ddc_mf_i[c*16+:16], ddc_mf_q[c*16+:16]
                 ));
          end else begin
            output_t head;
            head = expect_out[c].pop_front();
            if (head.i !== ddc_mf_i[c*16+:16] || head.q !== ddc_mf_q[c*16+:16]
                || head.sf !== ddc_mf_sf[c] || (head.sf && head.sfn !== ddc_mf_sfn[c*2+:2])) begin
              fail($sformatf(
                   "carrier %0d epoch %0d output %0d: got %h %h sf %0d/%0d, expected %h %h sf %0d/%0d",
                   c,
                   epoch[c],
                   matched[c],
                   ddc_mf_i[c*16+:16],
                   ddc_mf_q[c*16+:16],
                   ddc_mf_sf[c],
                   ddc_mf_sfn[c*2+:2],
                   head.i,
                   head.q,
                   head.sf,
                   head.sfn
                   ));
            end
            matched[c]++;
          end
        end
      end
      if (ddc_sf_pulse) begin
        if (expect_strobe.size() == 0) begin
          fail("unexpected strobe pulse");
        end else begin
          strobe_t head;
          head = expect_strobe.pop_front();
          if (head.sfn !== ddc_sfn || head.time_stamp !== ddc_sf_time) begin
            fail($sformatf(
                 "strobe %0d: got %0d %h, expected %0d %h",
                 strobes_matched,
                 ddc_sfn,
                 ddc_sf_time,
                 head.sfn,
                 head.time_stamp
                 ));
          end
          strobes_matched++;
        end
      end
    end
  end

  // STIMULUS
  task automatic run_stimulus(input string path);
    int fd;
    string line;
    int car, decim, v, sf;
    logic [31:0] nco;
    logic [ 7:0] mask;
    logic [15:0] i, q;
    logic [47:0] stamp;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL cannot open %s", path);
      $finish;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2) continue;
      case (line[0])
        "K": begin
          need_fields($sscanf(line.substr(2, line.len() - 1), "%h %h %h", car, decim, nco), 3, line);
          cfg_car_decim[car*3+:3] = decim[2:0];
          cfg_car_nco[car*32+:32] = nco;
        end
        "E": begin
          need_fields($sscanf(line.substr(2, line.len() - 1), "%h", mask), 1, line);
          for (int c = 0; c < NCAR; c++) begin
            if (mask[c] && !cfg_car_en[c]) begin
              epoch[c]++;
              close_epoch(c, epoch[c]);
            end
          end
          cfg_car_en = mask;
        end
        // Reset again for some clocks with the configuration held, so that the next sample
        // meets enabled carriers in the first clock after the reset.
        "R": begin
          need_fields($sscanf(line.substr(2, line.len() - 1), "%h", v), 1, line);
          rst_n = 1'b0;
          repeat (v) @(negedge clk);
          rst_n = 1'b1;
        end
        "S": begin
          need_fields($sscanf(line.substr(2, line.len() - 1), "%h %h %h %h %h", v, sf, i, q, stamp), 5, line);
          adc_valid = v[0];
          tmr_sf_strobe = sf[0];
          adc_i = i;
          adc_q = q;
          tmr_timestamp = stamp;
          stim_clocks++;
          @(negedge clk);
        end
        default: fail({"unknown stimulus line: ", line});
      endcase
    end
    $fclose(fd);
    adc_valid = 1'b0;
    tmr_sf_strobe = 1'b0;
  endtask

  // WATCHDOG
  int clocks = 0;
  always @(posedge clk) begin
    clocks++;
    if (clocks > 10_000_000 + WATCHDOG_SLACK) begin
      $display("FAIL watchdog expired after %0d clocks", clocks);
      $finish;
    end
  end

  // SEQUENCE
  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) begin
      $display("FAIL no +vectors= folder");
      $finish;
    end
    for (int c = 0; c < NCAR; c++) begin
      epoch[c]   = -1;
      matched[c] = 0;
    end
    load_expect({vectors, "/ddc_expect.txt"});
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    run_stimulus({vectors, "/ddc_stim.txt"});
    repeat (DRAIN_CLOCKS) @(negedge clk);
    for (int c = 0; c < NCAR; c++) close_epoch(c, epoch[c] + 1);
    if (expect_strobe.size() != 0)
      fail($sformatf("%0d strobe pulses missing", expect_strobe.size()));
    begin
      int total = 0;
      for (int c = 0; c < NCAR; c++) begin
        $display("carrier %0d: %0d outputs matched over %0d epochs", c, matched[c], epoch[c] + 1);
        total += matched[c];
      end
      $display("strobes matched: %0d, stimulus clocks: %0d", strobes_matched, stim_clocks);
      if (total == 0) fail("no output was compared");
    end
    if (errors == 0) $display("PASS tb_ddc");
    else $display("FAIL tb_ddc with %0d errors", errors);
    $finish;
  end

endmodule
