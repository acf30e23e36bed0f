package dbd_vector_pkg;

  function automatic bit blank(input byte character);
    return character == " " || character == "\t" || character == "\n" || character == "\r";
  endfunction

  function automatic string chomp(input string line);
    int last = line.len() - 1;
    while (last >= 0 && (line[last] == "\n" || line[last] == "\r")) last--;
    return last < 0 ? "" : line.substr(0, last);
  endfunction

  function automatic int count_fields(input string line);
    int count = 0;
    bit in_field = 0;
    for (int c = 0; c < line.len(); c++) begin
      if (!blank(line[c]) && !in_field) count++;
      in_field = !blank(line[c]);
    end
    return count;
  endfunction

  function automatic void split(input string line, ref string fields[$]);
    int start = -1;
    fields.delete();
    for (int c = 0; c <= line.len(); c++) begin
      if (c == line.len() || blank(line[c])) begin
        if (start >= 0) fields.push_back(line.substr(start, c - 1));
        start = -1;
      end else if (start < 0) begin
        start = c;
      end
    end
  endfunction

  function automatic bit hex_field(input string text);
    if (text.len() == 0) return 0;
    for (int c = 0; c < text.len(); c++) begin
      if (!(text[c] inside {["0" : "9"], ["a" : "f"], ["A" : "F"]})) return 0;
    end
    return 1;
  endfunction

  function automatic bit decimal_field(input string text);
    int first = (text.len() > 1 && text[0] inside {"-", "+"}) ? 1 : 0;
    if (text.len() == 0) return 0;
    for (int c = first; c < text.len(); c++) begin
      if (!(text[c] inside {["0" : "9"]})) return 0;
    end
    return 1;
  endfunction

  // one letter per conversion of a scan format, so "%s %h %d" gives "shd"
  function automatic string conversions(input string format);
    string kinds = "";
    for (int c = 0; c + 1 < format.len(); c++) begin
      if (format[c] == "%") begin
        kinds = {kinds, string'(format[c+1])};
        c++;
      end
    end
    return kinds;
  endfunction

  // $sscanf reads "12g4" as 12 and stops, and a field past the last conversion is not read at all,
  // so every field is checked whole against the conversion that reads it. Empty when the line is good.
  function automatic string field_problem(input string line, input int parsed, input string format);
    string fields[$];
    string kinds = conversions(format);
    split(line, fields);
    if (fields.size() != kinds.len()) return $sformatf("%0d fields where %0d are needed", fields.size(), kinds.len());
    foreach (fields[f]) begin
      if (kinds[f] inside {"h", "x"} && !hex_field(fields[f]))
        return $sformatf("field %0d (%s) is not a hex number", f + 1, fields[f]);
      if (kinds[f] == "d" && !decimal_field(fields[f]))
        return $sformatf("field %0d (%s) is not a decimal number", f + 1, fields[f]);
    end
    if (parsed != kinds.len()) return $sformatf("%0d of %0d fields read", parsed < 0 ? 0 : parsed, kinds.len());
    return "";
  endfunction

  // The fields of a line whose every field is hex, as records.txt holds them after its first word.
  function automatic string hex_fields_problem(input string fields[$], input int first);
    for (int f = first; f < fields.size(); f++) begin
      if (!hex_field(fields[f])) return $sformatf("field %0d (%s) is not a hex number", f + 1, fields[f]);
    end
    return "";
  endfunction

endpackage
