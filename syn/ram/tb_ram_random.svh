// Seeded xorshift words, included in each case module of tb_ram_map
longint unsigned state;

function automatic longint unsigned next_random();
  state = state ^ (state << 13);
  state = state ^ (state >> 7);
  state = state ^ (state << 17);
  return state;
endfunction

function automatic logic [WIDTH-1:0] random_word();
  logic [WIDTH-1:0] word;
  for (int i = 0; i < WIDTH; i += 64) begin
    longint unsigned bits = next_random();
    for (int j = 0; j < 64 && i + j < WIDTH; j++) word[i+j] = bits[j];
  end
  return word;
endfunction
