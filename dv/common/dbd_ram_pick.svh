// RANDOM ADDRESSES AND WORDS
// Half the addresses fall in the HOT_SPAN words from hot_base, which the including case module moves.
function automatic logic [AW-1:0] pick_addr();
  int addr;
  if ($urandom_range(1, 0) == 1) begin
    addr = hot_base + int'($urandom_range(HOT_SPAN - 1, 0));
  end else begin
    addr = int'($urandom_range(DEPTH - 1, 0));
  end
  if (addr > DEPTH - 1) begin
    addr = DEPTH - 1;
  end
  return AW'(addr);
endfunction

function automatic logic [WIDTH-1:0] pick_word();
  logic [WIDTH+31:0] word;
  for (int i = 0; i < WIDTH; i += 32) begin
    word[i+:32] = $urandom();
  end
  return word[WIDTH-1:0];
endfunction
