// ============================================================================
// wd_tb_trace.svh  Program trace reader
// ============================================================================

typedef struct {
  logic [63:0] pc;
  logic [31:0] bits;
  string       klass;
  string       op;
  int          rd;
  int          rs1;
  int          rs2;
  longint      imm;
  int          size;
  bit          is_signed;
  bit          fp;
  logic [63:0] rd_value;
  logic [63:0] address;
  logic [63:0] memory_value;
  int          wb_delay;
  int          exc_cause;
  logic [63:0] exc_tval;
} wd_tb_insn_t;

class wd_tb_trace;

  string       name;
  wd_tb_insn_t insns[$];
  wd_model_mem initial_memory;

  // Directed-test controls by instruction index
  int          group_length[int];
  bit          flush_at_commit[int];
  bit          pause_before[int];
  int          mispredict[int];
  wd_tb_insn_t wrong_path[int][$];
  int          inner_mispredict[int];
  // aq (bit 1) and rl (bit 0) of AMO, LR and SC records
  bit [1:0]    ordering[int];
  int          d6_from = -1;
  int          must_claim_from = -1;
  int          latency_from = -1;

  // Snoops sent a number of cycles after the decode of an instruction
  int          snoop_delay[int];
  logic [37:0] snoop_line[int];
  bit          snoop_down[int];

  function new(string name);
    this.name = name;
    initial_memory = new();
  endfunction

  // Returns 0 when the file is missing or a line does not parse.
  function bit load(string path);
    int          file;
    int          count;
    string       tag;
    string       line;
    logic [63:0] address;
    logic [63:0] value;
    wd_tb_insn_t insn;

    file = $fopen(path, "r");
    if (file == 0) begin
      $display("trace %s: cannot open %s", name, path);
      return 0;
    end
    while (!$feof(file)) begin
      if ($fgets(line, file) == 0) break;
      if (line.len() < 2 || line[0] == "#") continue;
      if (line[0] == "M") begin
        count = $sscanf(line, "%s %h %h", tag, address, value);
        if (count != 3) begin
          $display("trace %s: bad line %s", name, line);
          $fclose(file);
          return 0;
        end
        initial_memory.write_word(address, value);
      end else if (line[0] == "I") begin
        insn.wb_delay = 0;
        insn.exc_cause = -1;
        insn.exc_tval = '0;
        count = $sscanf(line, "%s %h %h %s %s %d %d %d %d %d %d %d %h %h %h", tag, insn.pc,
                        insn.bits, insn.klass, insn.op, insn.rd, insn.rs1, insn.rs2, insn.imm,
                        insn.size, insn.is_signed, insn.fp, insn.rd_value, insn.address,
                        insn.memory_value);
        if (count != 15) begin
          $display("trace %s: bad line %s", name, line);
          $fclose(file);
          return 0;
        end
        insns.push_back(insn);
      end else begin
        $display("trace %s: bad line %s", name, line);
        $fclose(file);
        return 0;
      end
    end
    $fclose(file);
    return insns.size() > 0;
  endfunction

  // Writes the records back in the trace format, for debugging a failure
  function void save(string path);
    int file = $fopen(path, "w");
    if (file == 0) return;
    foreach (insns[i])
      $fdisplay(file, "I %h %h %s %s %0d %0d %0d %0d %0d %0d %0d %h %h %h  # %0d", insns[i].pc,
                insns[i].bits, insns[i].klass, insns[i].op, insns[i].rd, insns[i].rs1, insns[i].rs2,
                insns[i].imm, insns[i].size, insns[i].is_signed, insns[i].fp, insns[i].rd_value,
                insns[i].address, insns[i].memory_value, i);
    $fclose(file);
  endfunction

endclass
