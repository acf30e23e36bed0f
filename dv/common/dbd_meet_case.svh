// CASE NAME, RESET AND RESULT
// A case is named by its seed, the last part of the run folder.
function automatic string case_name();
  string folder;
  if (!$value$plusargs("vectors=%s", folder)) return "";
  for (int i = folder.len() - 1; i >= 0; i--) begin
    if (folder[i] == "/") return folder.substr(i + 1, folder.len() - 1);
  end
  return "";
endfunction

task automatic reset_dut();
  rst_n = 0;
  tick(3);
  rst_n = 1;
  tick(4);
endtask

task automatic end_case(input string bench, input string name);
  tick(10);
  if (errors == 0) $display("PASS %s %s, %0d clocks", bench, name, cycle);
  else $display("FAIL %s %s, %0d errors", bench, name, errors);
  $finish;
endtask
