// ============================================================================
// wd_tb_gen.svh  Random and directed trace builder
// ============================================================================

// Builds programs in the trace format by executing each instruction as it is
// emitted, so every record carries its architectural values.

class wd_tb_gen;

  localparam logic [63:0] STACK_LOW  = 64'h8000_8000;
  localparam logic [63:0] STACK_TOP  = 64'h8000_b800;
  localparam logic [63:0] KSTACK_TOP = 64'h8000_c000;
  localparam logic [63:0] GLOBALS    = 64'h8001_0800;
  localparam logic [63:0] THREAD     = 64'h8001_2000;
  localparam logic [63:0] HEAP       = 64'h8002_0000;
  localparam logic [63:0] HEAP_SIZE  = 64'h0000_4000;

  wd_tb_trace     trace;
  logic [63:0]    regs[32];
  wd_model_mem    memory;
  logic [63:0]    pc;
  logic [63:0]    mscratch;
  logic [63:0]    remap[logic [63:0]];
  wd_model_atomic atomics;

  // Page-walk mappings as the program sees them, with its ASID and mode
  wd_tb_vmap     vmap;
  int            asid = 1;
  wd_satp_mode_e mode = SATP_SV39;

  // Knobs for random programs
  int          amo_pct      = 0;
  int          sfence_pct   = 0;
  int          misalign_pct = 5;

  function new(string name);
    trace = new(name);
    memory = new();
    atomics = new();
    pc = 64'h8000_0000;
    foreach (regs[i]) regs[i] = '0;
    mscratch = KSTACK_TOP;
  endfunction

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------

  function int emit(string klass, string op, int rd, int rs1, int rs2, longint imm, int size = 3,
                    bit is_signed = 1, logic [63:0] rd_value = 0, logic [63:0] address = 0,
                    logic [63:0] memory_value = 0);
    wd_tb_insn_t insn;
    insn.pc = pc;
    insn.bits = 32'h0000_0013;
    insn.klass = klass;
    insn.op = op;
    insn.rd = rd;
    insn.rs1 = rs1;
    insn.rs2 = rs2;
    insn.imm = imm;
    insn.size = size;
    insn.is_signed = is_signed;
    insn.fp = 0;
    insn.rd_value = rd == 0 ? '0 : rd_value;
    insn.address = address;
    insn.memory_value = memory_value;
    insn.wb_delay = 0;
    insn.exc_cause = -1;
    insn.exc_tval = '0;
    trace.insns.push_back(insn);
    if (rd != 0 && klass != "store" && klass != "branch") regs[rd] = rd_value;
    pc += 4;
    return trace.insns.size() - 1;
  endfunction

  function int addi(int rd, int rs1, longint imm);
    return emit("alu", "addi", rd, rs1, 0, imm, 3, 1, regs[rs1] + 64'(imm));
  endfunction

  function int lui(int rd, logic [31:0] value);
    longint imm = longint'($signed({value[31:12], 12'h000}));
    return emit("alu", "lui", rd, 0, 0, imm, 3, 1, 64'(imm));
  endfunction

  function int auipc(int rd, longint imm);
    return emit("alu", "auipc", rd, 0, 0, imm, 3, 1, pc + 64'(imm));
  endfunction

  // auipc and addi with a legal 12-bit low part
  function int load_address(int rd, logic [63:0] target);
    longint delta = longint'(target - pc);
    longint high = (delta + 64'h800) & ~longint'(64'hfff);
    void'(auipc(rd, high));
    return addi(rd, rd, delta - high);
  endfunction

  function int alu(string op, int rd, int rs1, int rs2);
    logic [63:0] a = regs[rs1];
    logic [63:0] b = regs[rs2];
    logic [63:0] value;
    case (op)
      "add": value = a + b;
      "sub": value = a - b;
      "or":  value = a | b;
      "xor": value = a ^ b;
      "and": value = a & b;
      default: value = a * b;
    endcase
    return emit(op == "mul" ? "muldiv" : "alu", op, rd, rs1, rs2, 0, 3, 1, value);
  endfunction

  // Window pages of the page-walk model alias RAM pages
  function logic [63:0] backing(logic [63:0] address);
    logic [63:0] page = {address[63:12], 12'h000};
    if (vmap != null) begin
      int index = vmap.find(address, asid, mode);
      if (index >= 0)
        return wd_tb_ptw::PHYS_KEY | (vmap.maps[index].paddr + (address - vmap.maps[index].vaddr));
    end
    if (remap.exists(page)) return remap[page] + 64'(address[11:0]);
    if (address >= wd_tb_ptw::FAULT_VA &&
        address < wd_tb_ptw::FAULT_VA + 64'(wd_tb_ptw::FAULT_PAGES * 4096))
      return address - wd_tb_ptw::FAULT_VA + wd_tb_ptw::FAULT_BACK;
    return address;
  endfunction

  function logic [63:0] read_memory(logic [63:0] address, int size);
    logic [63:0] value = '0;
    for (int i = 0; i < (1 << size); i++)
      value[8*i+:8] = memory.read_byte(backing(address + 64'(i)));
    return value;
  endfunction

  function void write_memory(logic [63:0] address, int size, logic [63:0] value);
    for (int i = 0; i < (1 << size); i++) memory.write_byte(backing(address + 64'(i)), value[8*i+:8]);
  endfunction

  function int load(int rd, int rs1, longint imm, int size = 3, bit is_signed = 1);
    logic [63:0] address = regs[rs1] + 64'(imm);
    logic [63:0] raw = read_memory(address, size);
    return emit("load", "ld", rd, rs1, 0, imm, size, is_signed,
                wd_tb_core::extend(raw, size, is_signed), address, raw);
  endfunction

  function int store(int rs2, int rs1, longint imm, int size = 3);
    logic [63:0] address = regs[rs1] + 64'(imm);
    logic [63:0] value = size == 3 ? regs[rs2] : regs[rs2] & ((64'h1 << (8 << size)) - 1);
    write_memory(address, size, value);
    return emit("store", "sd", 0, rs1, rs2, imm, size, 0, 0, address, value);
  endfunction

  // A load or store that traps: rd and memory keep their values
  function int load_fault(int rd, int rs1, longint imm, int cause, int size = 3);
    logic [63:0] address = regs[rs1] + 64'(imm);
    int          entry = emit("load", "ld", rd, rs1, 0, imm, size, 1, regs[rd], address, 0);
    trace.insns[entry].exc_cause = cause;
    trace.insns[entry].exc_tval = address;
    return entry;
  endfunction

  function int store_fault(int rs2, int rs1, longint imm, int cause, int size = 3);
    logic [63:0] address = regs[rs1] + 64'(imm);
    int          entry = emit("store", "sd", 0, rs1, rs2, imm, size, 0, 0, address, regs[rs2]);
    trace.insns[entry].exc_cause = cause;
    trace.insns[entry].exc_tval = address;
    return entry;
  endfunction

  // A store whose line is lost on an L2 error: memory keeps its value
  function int store_lost(int rs2, int rs1, longint imm, int size = 3);
    logic [63:0] address = regs[rs1] + 64'(imm);
    logic [63:0] value = size == 3 ? regs[rs2] : regs[rs2] & ((64'h1 << (8 << size)) - 1);
    return emit("store", "sd", 0, rs1, rs2, imm, size, 0, 0, address, value);
  endfunction

  function int lr(int rd, int rs1, int size = 3);
    logic [63:0] address = regs[rs1];
    logic [63:0] raw = read_memory(address, size);
    atomics.load_reserved(backing(address));
    return emit("lr", size == 3 ? "lr.d" : "lr.w", rd, rs1, 0, 0, size, 1,
                wd_tb_core::extend(raw, size, 1), address, raw);
  endfunction

  function int sc(int rd, int rs1, int rs2, int size = 3);
    logic [63:0] address = regs[rs1];
    logic [63:0] value = size == 3 ? regs[rs2] : regs[rs2] & 64'hffff_ffff;
    bit          success = atomics.store_conditional(backing(address));
    if (success) write_memory(address, size, value);
    return emit("sc", size == 3 ? "sc.d" : "sc.w", rd, rs1, rs2, 0, size, 1, success ? 0 : 1,
                address, value);
  endfunction

  // Any AMO function by name, word or doubleword
  function int amo(string op, int rd, int rs1, int rs2, int size = 3);
    logic [63:0] address = regs[rs1];
    logic [63:0] raw = read_memory(address, size);
    write_memory(address, size, wd_model_atomic::amo_value(op, raw, regs[rs2], size));
    return emit("amo", {op, size == 3 ? ".d" : ".w"}, rd, rs1, rs2, 0, size, 1,
                wd_tb_core::extend(raw, size, 1), address, raw);
  endfunction

  // An atomic whose fill the L2 fails: rd and memory keep their values
  function int atomic_l2_error(string klass, string op, int rd, int rs1, int rs2, int size = 3);
    logic [63:0] address = regs[rs1];
    int          cause = atomics.l2_error(klass);
    int          entry = emit(klass, {op, size == 3 ? ".d" : ".w"}, rd, rs1, rs2, 0, size, 1,
                              regs[rd], address);
    trace.insns[entry].exc_cause = cause;
    trace.insns[entry].exc_tval = address;
    return entry;
  endfunction

  // Swaps rd with mscratch, as a trap entry does
  function int csrrw_scratch(int rd, int rs1);
    logic [63:0] old = mscratch;
    mscratch = regs[rs1];
    return emit("csr", "csrrw", rd, rs1, 0, 12'h340, 3, 1, old);
  endfunction

  function int branch();
    return emit("branch", "bne", 0, 10, 11, 8);
  endfunction

  function int call_link();
    return emit("jump", "jal", 1, 0, 0, 64, 3, 1, pc + 4);
  endfunction

  function int ret();
    return emit("jump", "jalr", 0, 1, 0, 0);
  endfunction

  function int amo_add(int rd, int rs1, int rs2);
    return amo("amoadd", rd, rs1, rs2);
  endfunction

  function int fence();
    return emit("fence", "fence", 0, 0, 0, 0);
  endfunction

  function int sfence();
    return emit("system", "sfence.vma", 0, 0, 0, 0);
  endfunction

  // --------------------------------------------------------------------------
  // Programs
  // --------------------------------------------------------------------------

  function void seed_memory();
    for (logic [63:0] a = STACK_LOW; a < KSTACK_TOP; a += 8) begin
      memory.write_word(a, {32'($urandom()), 32'($urandom())});
      trace.initial_memory.write_word(a, memory.read_word(a));
    end
    for (logic [63:0] a = GLOBALS - 64'h800; a < THREAD + 64'h100; a += 8) begin
      memory.write_word(a, {32'($urandom()), 32'($urandom())});
      trace.initial_memory.write_word(a, memory.read_word(a));
    end
    // Heap words hold pointers into the heap, for pointer chasing
    for (logic [63:0] a = HEAP; a < HEAP + HEAP_SIZE; a += 8) begin
      logic [63:0] value = HEAP + 64'(8 * $urandom_range(int'(HEAP_SIZE / 8) - 1));
      memory.write_word(a, value);
      trace.initial_memory.write_word(a, value);
    end
  endfunction

  // Bases are formed by auipc and addi, as start-up code does
  function void setup();
    seed_memory();
    void'(load_address(2, STACK_TOP));
    void'(load_address(3, GLOBALS));
    void'(load_address(4, THREAD));
    void'(addi(8, 2, 0));
    void'(load_address(10, HEAP));
    for (int r = 11; r < 16; r++) void'(addi(r, 10, 8 * r));
  endfunction

  function int frame_offset(int frame, int size);
    int bytes = 1 << size;
    int offset = $urandom_range(frame - bytes);
    if ($urandom_range(99) >= misalign_pct) offset = offset & ~(bytes - 1);
    return offset;
  endfunction

  // One call: prologue, body, epilogue
  function void random_call(int depth);
    int frame = 16 * $urandom_range(16, 2);
    int body = $urandom_range(24, 4);
    void'(call_link());
    void'(addi(2, 2, -frame));
    void'(store(1, 2, frame - 8));
    void'(store(8, 2, frame - 16));
    void'(addi(8, 2, frame));
    for (int i = 0; i < body; i++) begin
      int pick = $urandom_range(99);
      int size = $urandom_range(3);
      int rd = 10 + $urandom_range(5);
      if (pick < 25) void'(load(rd, 2, frame_offset(frame - 16, size), size, $urandom_range(1)));
      else if (pick < 40) void'(store(rd, 2, frame_offset(frame - 16, size), size));
      else if (pick < 48) void'(load(rd, 8, -frame + frame_offset(frame - 16, size), size, 1));
      else if (pick < 52) void'(load(rd, 3, 8 * $urandom_range(255) - 1024, 3));
      else if (pick < 55) void'(load(rd, 4, 8 * $urandom_range(31), 3));
      else if (pick < 60) begin
        void'(addi(rd, 2, 8 * $urandom_range((frame - 16) / 8 - 1)));
        void'(load(10 + $urandom_range(5), rd, 0, 3));
      end else if (pick < 65) begin
        void'(load_address(rd, HEAP + 64'(8 * $urandom_range(255))));
        void'(load(rd, rd, 0, 3));
        void'(load(10 + $urandom_range(5), rd, 0, 3));
      end else if (pick < 72) void'(alu($urandom_range(1) ? "add" : "mul", rd, 10 + $urandom_range(5),
                                        $urandom_range(1) ? 0 : 10 + $urandom_range(5)));
      else if (pick < 80) void'(branch());
      else if (pick < 84 && depth < 4) random_call(depth + 1);
      else if (pick < 86) begin
        void'(store(2, 3, 16));
        void'(load(2, 3, 16));
      end else if (pick < 88) trap_entry();
      else if (pick < 88 + amo_pct) begin
        // AMOs add to words above the pointer-chase roots, so that every
        // chased pointer stays inside the heap
        void'(load_address(rd, HEAP + 64'h800 + 64'(8 * $urandom_range(255))));
        void'(amo_add(10 + $urandom_range(5), rd, 11));
      end else if (pick < 90 + amo_pct) void'(fence());
      else if (pick < 90 + amo_pct + sfence_pct) void'(sfence());
      else void'(alu("or", rd, $urandom_range(1) ? 2 : 0, 0));
    end
    void'(load(1, 2, frame - 8));
    void'(load(8, 2, frame - 16));
    void'(addi(2, 2, frame));
    void'(ret());
  endfunction

  // csrrw sp with mscratch, a short handler on the other stack, and back
  function void trap_entry();
    void'(csrrw_scratch(2, 2));
    void'(addi(2, 2, -64));
    void'(store(10, 2, 8));
    void'(load(10, 2, 8));
    void'(addi(2, 2, 64));
    void'(csrrw_scratch(2, 2));
  endfunction

  function void random_program(int calls);
    setup();
    for (int i = 0; i < calls; i++) random_call(0);
  endfunction

endclass
