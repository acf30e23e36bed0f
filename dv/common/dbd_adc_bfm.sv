module dbd_adc_bfm #(
    parameter int SW = 16
) (
    input  logic          clk,
    output logic          adc_valid,
    output logic [SW-1:0] adc_i,
    output logic [SW-1:0] adc_q,
    output logic          sample_tick,  // a stimulus line is on the ports
    output logic          sample_mark   // its strobe column
);
  import dbd_vector_pkg::chomp;
  import dbd_vector_pkg::count_fields;

  // KNOBS
  // Gap clocks are inserted between stimulus lines and carry no sample, so the stream of lines and
  // the timestamps that the timing source gives them stay those of the model.
  int unsigned     gap_percent = 0;  // chance of a gap before a line
  int unsigned     gap_longest = 1;  // clocks in a gap, drawn from 1 to this
  int              gap_state = 1;  // $random state, set from the seed name

  // STATE
  longint unsigned line = 0;  // stimulus lines on the ports so far
  longint unsigned gap_clocks = 0;
  longint unsigned clock_count = 0;
  longint unsigned first_clock = 0;  // clock of the first stimulus line
  bit              done = 1'b0;
  int unsigned     errors = 0;

  initial begin
    adc_valid   = 1'b0;
    adc_i       = '0;
    adc_q       = '0;
    sample_tick = 1'b0;
    sample_mark = 1'b0;
  end

  function automatic void fail(string text);
    $display("FAIL adc_bfm: %s (%0d lines played)", text, line);
    errors++;
  endfunction

  // FNV-1a over the name, so a seed name gives the same pattern on every simulator seed
  function automatic int seed_of(string name);
    logic [31:0] hash = 32'h811c_9dc5;
    for (int c = 0; c < name.len(); c++) hash = (hash ^ {24'd0, name[c]}) * 32'h0100_0193;
    return int'(hash);
  endfunction

  task automatic set_gaps(input int unsigned percent, input int unsigned longest, input string seed_name);
    gap_percent = percent;
    gap_longest = (longest == 0) ? 1 : longest;
    gap_state   = seed_of(seed_name);
    $display("adc_bfm: gaps before %0d%% of the lines, up to %0d clocks, seed %s", percent, gap_longest, seed_name);
  endtask

  // Reads the line "percent longest seed_name" from a file that the scenario writes only when it asks for gaps.
  task automatic load_gaps(input string path);
    int fd;
    int lines = 0;
    int number = 0;
    int unsigned percent, longest;
    string seed_name;
    string text;
    string problem;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    while ($fgets(text, fd)) begin
      number++;
      if (count_fields(text) == 0) continue;
      lines++;
      problem = dbd_vector_pkg::field_problem(text, $sscanf(text, "%d %d %s", percent, longest, seed_name), "%d %d %s");
      if (lines > 1) fail($sformatf("%s line %0d: more than one gap line", path, number));
      else if (problem != "") fail($sformatf("%s line %0d: %s", path, number, problem));
      else set_gaps(percent, longest, seed_name);
    end
    $fclose(fd);
    if (lines == 0) fail({"no gap line in ", path});
  endtask

  always @(posedge clk) clock_count <= clock_count + 1;

  task automatic idle();
    adc_valid   <= 1'b0;
    sample_tick <= 1'b0;
    sample_mark <= 1'b0;
  endtask

  // STIMULUS
  // One line per clock: valid, I, Q and the superframe strobe, in hex.
  task automatic play(input string path);
    int fd;
    int number = 0;
    int v, i, q, s;
    string text;
    string word;
    string problem;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail({"no ", path});
      done = 1'b1;
      return;
    end
    // Line by line, so that a short line fails instead of taking the fields of the next one.
    while ($fgets(text, fd)) begin
      number++;
      if ($sscanf(text, "%s", word) != 1) continue;
      problem = dbd_vector_pkg::field_problem(text, $sscanf(text, "%h %h %h %h", v, i, q, s), "%h %h %h %h");
      if (problem != "") begin
        fail($sformatf("%s line %0d: %s: %s", path, number, problem, dbd_vector_pkg::chomp(text)));
        break;
      end
      if (gap_percent != 0 && $unsigned($random(gap_state)) % 100 < gap_percent) begin
        int unsigned length;
        length = 1 + $unsigned($random(gap_state)) % gap_longest;
        repeat (length) begin
          @(posedge clk);
          idle();
        end
        gap_clocks += 64'(length);
      end
      @(posedge clk);
      if (line == 0) first_clock = clock_count;
      adc_valid   <= v[0];
      adc_i       <= i[SW-1:0];
      adc_q       <= q[SW-1:0];
      sample_tick <= 1'b1;
      sample_mark <= s[0];
      line = line + 1;
    end
    $fclose(fd);
    if (line == 0) fail({"no stimulus line in ", path});
    @(posedge clk);
    idle();
    done = 1'b1;
    if (gap_percent != 0) begin
      $display("adc_bfm: %0d lines, %0d gap clocks", line, gap_clocks);
      if (gap_clocks == 0) fail("gaps asked for and none inserted");
    end
  endtask

endmodule
