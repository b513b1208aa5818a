// ============================================================================
// wd_model_mem.svh  Sparse byte-addressed memory model
// ============================================================================

typedef struct {
  logic [63:0] value;
  longint      performed;
  longint      offered;
} wd_model_write_t;

class wd_model_mem;

  protected logic [63:0] words[logic [63:0]];

  // Second-agent writes by doubleword, in the order the L2 performed them
  protected logic [63:0]     initial_words[logic [63:0]];
  protected wd_model_write_t agent_writes[logic [63:0]][$];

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

  // --------------------------------------------------------------------------
  // Second-agent writes
  // --------------------------------------------------------------------------

  // Performed is the cycle the L2 made the write visible. Offered is the
  // first cycle this L1 offered the answer that gave the line up, or -1 when
  // the line was taken without an answer.
  function void agent_write(logic [63:0] address, logic [63:0] value, longint performed,
                            longint offered);
    logic [63:0] key = {address[63:3], 3'b000};
    if (!agent_writes.exists(key)) initial_words[key] = read_word(key);
    agent_writes[key].push_back('{value, performed, offered});
    write_word(key, value);
  endfunction

  function bit agent_written(logic [63:0] address);
    return agent_writes.exists({address[63:3], 3'b000});
  endfunction

  function int agent_write_count(logic [63:0] address);
    logic [63:0] key = {address[63:3], 3'b000};
    return agent_writes.exists(key) ? agent_writes[key].size() : 0;
  endfunction

  // Values of the doubleword that a load committed in this cycle may return,
  // newest first. Write k may be seen once it is performed. When write k+1
  // took the line through an answer of this L1, write k stays legal through
  // the cycle after that answer was first offered, so both may be legal in
  // one cycle. Without an answer it ends when write k+1 is performed. A load
  // still uncommitted after that must have been replayed. Returns 0 when no
  // value is legal. Each value also gives the span of L2 order in which the
  // doubleword held it, from its write's perform up to the next one, so that
  // values of two doublewords can be checked for one snapshot of the line.
  function bit agent_value_at_commit(logic [63:0] address, longint commit,
                                     output logic [63:0] values[$], output longint held_from[$],
                                     output longint held_until[$]);
    logic [63:0] key = {address[63:3], 3'b000};
    values.delete();
    held_from.delete();
    held_until.delete();
    if (!agent_writes.exists(key)) begin
      values.push_back(read_word(key));
      held_from.push_back(-1);
      held_until.push_back(64'h7fff_ffff_ffff_ffff);
      return 1;
    end
    for (int k = agent_writes[key].size() - 1; k >= -1; k--) begin
      longint seen_from = k < 0 ? -1 : agent_writes[key][k].performed;
      longint seen_until = 64'h7fff_ffff_ffff_ffff;
      longint next = 64'h7fff_ffff_ffff_ffff;
      if (k + 1 < agent_writes[key].size()) begin
        next = agent_writes[key][k+1].performed;
        seen_until = agent_writes[key][k+1].offered < 0 ? next : agent_writes[key][k+1].offered + 1;
      end
      if (commit > seen_from && commit <= seen_until) begin
        values.push_back(k < 0 ? initial_words[key] : agent_writes[key][k].value);
        held_from.push_back(seen_from);
        held_until.push_back(next);
      end
    end
    return values.size() > 0;
  endfunction

  // Which write, if any, gave this doubleword value; -1 is the value before the first
  function int agent_write_of(logic [63:0] address, logic [63:0] value);
    logic [63:0] key = {address[63:3], 3'b000};
    int          found = -2;
    if (!agent_writes.exists(key)) return read_word(key) == value ? -1 : -2;
    if (initial_words[key] == value) found = -1;
    foreach (agent_writes[key][k]) if (agent_writes[key][k].value == value) found = k;
    return found;
  endfunction

  function string agent_history(logic [63:0] address);
    logic [63:0] key = {address[63:3], 3'b000};
    string       text;
    if (!agent_writes.exists(key)) return "no second-agent writes";
    text = $sformatf("before %h", initial_words[key]);
    foreach (agent_writes[key][k])
      text = {text, $sformatf("; write %0d %h offered %0d performed %0d", k,
                              agent_writes[key][k].value, agent_writes[key][k].offered,
                              agent_writes[key][k].performed)};
    return text;
  endfunction

endclass
