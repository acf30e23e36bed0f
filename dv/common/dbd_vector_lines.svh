// VECTOR LINES
function automatic bit skip_line(string line);
  return (line.len() == 0) || (line.getc(0) == "#") || (line.getc(0) == "\n");
endfunction

// A vector line must give all its fields; one that does not is an error, not a line of old values.
task automatic need_fields(input int got, input int want, input string line);
  if (got != want) begin
    $display("ERROR unreadable vector line (%0d of %0d fields): %s", got < 0 ? 0 : got, want, line);
    errors++;
  end
endtask
