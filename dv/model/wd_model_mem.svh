// ============================================================================
// wd_model_mem.svh  Sparse byte-addressed memory model
// ============================================================================

class wd_model_mem;

  protected logic [63:0] words[logic [63:0]];

  function logic [63:0] read_word(logic [63:0] address);
    logic [63:0] key = {address[63:3], 3'b000};
    return words.exists(key) ? words[key] : 64'h0;
  endfunction

  function void write_word(logic [63:0] address, logic [63:0] value);
    words[{address[63:3], 3'b000}] = value;
  endfunction

  function logic [7:0] read_byte(logic [63:0] address);
    logic [63:0] word = read_word(address);
    return word[8*address[2:0]+:8];
  endfunction

  function void write_byte(logic [63:0] address, logic [7:0] value);
    logic [63:0] word = read_word(address);
    word[8*address[2:0]+:8] = value;
    write_word(address, word);
  endfunction

  // Little-endian access of 1 << size bytes, any alignment
  function logic [63:0] read(logic [63:0] address, int size);
    logic [63:0] value = '0;
    for (int i = 0; i < (1 << size); i++) value[8*i+:8] = read_byte(address + 64'(i));
    return value;
  endfunction

  function void write(logic [63:0] address, int size, logic [63:0] value);
    for (int i = 0; i < (1 << size); i++) write_byte(address + 64'(i), value[8*i+:8]);
  endfunction

  function logic [511:0] read_line(logic [63:0] address);
    logic [511:0] line;
    for (int i = 0; i < 8; i++) line[64*i+:64] = read_word({address[63:6], 6'(8 * i)});
    return line;
  endfunction

  function void write_line(logic [63:0] address, logic [511:0] line);
    for (int i = 0; i < 8; i++) write_word({address[63:6], 6'(8 * i)}, line[64*i+:64]);
  endfunction

  function bit first_word(output logic [63:0] address);
    return words.first(address) == 1;
  endfunction

  function bit next_word(ref logic [63:0] address);
    return words.next(address) == 1;
  endfunction

  function void copy_from(wd_model_mem other);
    words = other.words;
  endfunction

endclass
