// Stand-ins for the top-level checker and bus monitor, whose internal buses a flat netlist lacks.
module dbd_gl_top_checker;

  localparam int NVNO = 8;
  localparam int FIRST_END = 2;  // counters 2 to 11 each end a window
  localparam int LAST_END = 11;

  // The window counts of btp and det are taken from the model's expected counters, so the
  // testbench's accounting compares the netlist with the model instead of with btp's own bus.
  int unsigned windows_issued[NVNO];
  int unsigned windows_refused[NVNO];

  initial begin
    string vectors;
    int fd;
    int unsigned v, k, value;
    int unsigned opened[NVNO];
    string line;
    string word;
    string problem;
    int lines;
    int number;
    for (int n = 0; n < NVNO; n++) begin
      windows_issued[n] = 0;
      opened[n] = 0;
    end
    if (!$value$plusargs("vectors=%s", vectors)) vectors = ".";
    fd = $fopen({vectors, "/stats.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL gl: no stats.txt for the window counts");
    // line by line, and every line read, so that no counter is left out of the window counts
    lines  = 0;
    number = 0;
    while ($fgets(line, fd)) begin
      number++;
      if ($sscanf(line, "%s", word) != 1) continue;
      problem = dbd_vector_pkg::field_problem(line, $sscanf(line, "%h %h %h", v, k, value), "%h %h %h");
      if (problem == "" && v >= NVNO) problem = $sformatf("VNO %0d of %0d", v, NVNO);
      if (problem != "") $fatal(1, "FAIL gl: stats.txt line %0d: %s: %s", number, problem, dbd_vector_pkg::chomp(line));
      lines++;
      if (k == 0) opened[v] = value;
      if (k >= FIRST_END && k <= LAST_END) windows_issued[v] += value;
    end
    $fclose(fd);
    if (lines == 0) $fatal(1, "FAIL gl: stats.txt holds no counter for the window counts");
    for (int n = 0; n < NVNO; n++) windows_refused[n] = windows_issued[n] - opened[n];
  end

endmodule

module dbd_gl_bus_monitor;

  logic       sch_adm_valid = 1'b0;
  logic       sch_adm_grant = 1'b0;
  logic [6:0] sch_adm_desc = '0;
  logic       hdr_adm_valid = 1'b0;
  logic       sch_adm_ready = 1'b0;
  logic [2:0] hdr_adm_vno = '0;
  logic       dmp_end_valid = 1'b0;
  logic [1:0] dmp_end_code = '0;
  logic [6:0] dmp_end_desc = '0;
  logic       sch_dec_valid = 1'b0;
  logic       ldpc_dec_ready = 1'b0;
  logic [6:0] sch_dec_desc = '0;
  logic       ldpc_done_valid = 1'b0;

  // Target measurements read the decoder buses, so a scenario with one cannot run here.
  initial begin
    string vectors;
    int fd;
    if (!$value$plusargs("vectors=%s", vectors)) vectors = ".";
    fd = $fopen({vectors, "/target.txt"}, "r");
    if (fd != 0) $fatal(1, "FAIL gl: target scenarios need the internal decoder buses");
  end

endmodule

bind dbd_top dbd_gl_top_checker top_checker ();
bind dbd_top dbd_gl_bus_monitor bus_monitor ();
