// ============================================================================
// wd_model_tracker.svh  Register value tracker reference model
// ============================================================================

// The model follows the register-state rules, checkpoints and recovery of the
// Interface specification, sections 4.2 and 4.3. A learn presented in cycle L
// is applied in L+1, so the group in T2 in L+1 sees it, and so does a
// checkpoint written then.

typedef enum int {
  MS_UNKNOWN,
  MS_PENDING,
  MS_KNOWN
} wd_model_rstate_e;

typedef struct {
  wd_model_rstate_e state;
  logic [63:0]      value;
  int               tag;
  logic [63:0]      delta;
} wd_model_reg_t;

typedef struct {
  bit             valid;
  wd_model_reg_t  regs[32];
  bit             written[32];
} wd_model_ckpt_t;

// Outcome of one uop at T2
typedef struct {
  bit          writes_rd;
  bit          trackable;
  bit          elim_certain;
  bit          elim_possible;
  logic [63:0] elim_value;
  bit          is_mem;
  bit          res_certain;
  bit          res_possible;
  logic [63:0] vaddr;
  wd_pkg::wd_res_e cause;
} wd_model_pred_t;

typedef struct {
  longint      cycle;
  int          tag;
  logic [63:0] value;
} wd_model_learn_t;

class wd_model_tracker;

  bit             track_all;
  wd_model_reg_t  regs[32];
  wd_model_ckpt_t ckpts[wd_pkg::NUM_CKPTS];

  function new(bit track_all);
    this.track_all = track_all;
    reset();
  endfunction

  function bit tracked(int index);
    return index == 0 || track_all || index == 2 || index == 8;
  endfunction

  static function bit is_base(int index);
    return index == 2 || index == 3 || index == 4 || index == 8;
  endfunction

  function void reset();
    foreach (regs[i]) begin
      regs[i].state       = i == 0 ? MS_KNOWN : MS_UNKNOWN;
      regs[i].value       = '0;
      regs[i].tag         = 0;
      regs[i].delta       = '0;
    end
    foreach (ckpts[i]) ckpts[i].valid = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Flush and recovery
  // --------------------------------------------------------------------------

  function void flush(logic [63:0] sp, logic [63:0] s0, logic [63:0] gp, logic [63:0] tp);
    logic [63:0] values[4] = '{sp, s0, gp, tp};
    int          index[4] = '{2, 8, 3, 4};
    for (int i = 1; i < 32; i++) regs[i].state = MS_UNKNOWN;
    for (int i = 0; i < 4; i++) begin
      if (!tracked(index[i])) continue;
      regs[index[i]].state       = MS_KNOWN;
      regs[index[i]].value       = values[i];
    end
  endfunction

  function void recover(int id);
    if (!ckpts[id].valid) begin
      $error("model: recovery to checkpoint %0d that was never taken", id);
      return;
    end
    for (int i = 1; i < 32; i++) begin
      if (!ckpts[id].written[i]) continue;
      if (is_base(i) && tracked(i)) regs[i] = ckpts[id].regs[i];
      else regs[i].state = MS_UNKNOWN;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Learning
  // --------------------------------------------------------------------------

  static function void apply_learn(ref wd_model_reg_t entry, input int tag,
                                   input logic [63:0] value);
    if (entry.state == MS_PENDING && entry.tag == tag) begin
      entry.state = MS_KNOWN;
      entry.value = value + entry.delta;
    end
  endfunction

  function void learn(int tag, logic [63:0] value);
    for (int i = 1; i < 32; i++) apply_learn(regs[i], tag, value);
    foreach (ckpts[c]) begin
      if (!ckpts[c].valid) continue;
      for (int i = 1; i < 32; i++) apply_learn(ckpts[c].regs[i], tag, value);
    end
  endfunction

  // --------------------------------------------------------------------------
  // T2 evaluation
  // --------------------------------------------------------------------------

  // Returns 2 when the source is KNOWN and 0 when it is not
  function int source_known(int index, output logic [63:0] value);
    value = regs[index].value;
    return index == 0 || regs[index].state == MS_KNOWN ? 2 : 0;
  endfunction

  // A satp write with a destination (csrrw rd, satp) writes rd like OP_OTHER
  function bit writes_integer_rd(wd_pkg::wd_dec_uop_t uop);
    if (uop.rd == 0) return 0;
    case (uop.op)
      wd_pkg::OP_NONE, wd_pkg::OP_STORE, wd_pkg::OP_FENCE: return 0;
      wd_pkg::OP_LOAD: return !uop.fp;
      default: return 1;
    endcase
  endfunction

  // Copy source of an x0 idiom, or -1; -2 for and with x0 (zero)
  static function int idiom_source(wd_pkg::wd_dec_uop_t uop);
    case (uop.op)
      wd_pkg::OP_ADD, wd_pkg::OP_OR: begin
        if (uop.rs2 == 0) return uop.rs1;
        if (uop.rs1 == 0) return uop.rs2;
      end
      wd_pkg::OP_SUB, wd_pkg::OP_XOR: if (uop.rs2 == 0) return uop.rs1;
      wd_pkg::OP_AND: if (uop.rs1 == 0 || uop.rs2 == 0) return -2;
      default: ;
    endcase
    return -1;
  endfunction

  function void set_rd(int rd, wd_model_reg_t entry);
    if (rd == 0) return;
    if (!tracked(rd)) entry.state = MS_UNKNOWN;
    regs[rd] = entry;
    foreach (ckpts[c]) if (ckpts[c].valid) ckpts[c].written[rd] = 1;
  endfunction

  // One uop in program order; a branch takes its checkpoint after its own effect.
  function wd_model_pred_t t2(wd_pkg::wd_dec_uop_t uop);
    wd_model_pred_t pred;
    wd_model_reg_t  entry;
    logic [63:0]    value;
    logic [63:0]    imm;
    int             known;
    int             source;

    pred = '{cause: wd_pkg::RES_EARLY, default: 0};
    imm = {{32{uop.imm[31]}}, uop.imm};
    pred.writes_rd = writes_integer_rd(uop);

    entry.state       = MS_PENDING;
    entry.value       = '0;
    entry.tag         = int'(uop.rob_tag);
    entry.delta       = '0;

    // Memory address
    if (uop.op inside {wd_pkg::OP_LOAD, wd_pkg::OP_STORE, wd_pkg::OP_AMO, wd_pkg::OP_LR,
                       wd_pkg::OP_SC}) begin
      pred.is_mem = 1;
      known = source_known(uop.rs1, value);
      pred.vaddr = value + imm;
      pred.res_certain = known == 2;
      pred.res_possible = known >= 1;
      if (known < 2) begin
        if (!tracked(uop.rs1)) pred.cause = wd_pkg::RES_UNTRACKED;
        else if (regs[uop.rs1].state == MS_UNKNOWN) pred.cause = wd_pkg::RES_UNKNOWN;
        else pred.cause = wd_pkg::RES_PENDING;
      end
    end

    // Destination
    source = -1;
    if (uop.op == wd_pkg::OP_ADDI) source = uop.rs1;
    else if (uop.op inside {wd_pkg::OP_ADD, wd_pkg::OP_SUB, wd_pkg::OP_OR, wd_pkg::OP_XOR,
                            wd_pkg::OP_AND}) begin
      source = idiom_source(uop);
      if (source >= 0) imm = '0;
    end

    if (!pred.writes_rd) begin
    end else if (uop.op == wd_pkg::OP_LUI || uop.op == wd_pkg::OP_AUIPC || source == -2) begin
      pred.trackable     = 1;
      entry.state        = MS_KNOWN;
      entry.value        = uop.op == wd_pkg::OP_LUI ? imm : uop.op == wd_pkg::OP_AUIPC ?
                           uop.pc + imm : '0;
      pred.elim_certain  = tracked(uop.rd);
      pred.elim_possible = 1;
      pred.elim_value    = entry.value;
    end else if (source >= 0) begin
      pred.trackable = 1;
      known = source_known(source, value);
      if (regs[source].state == MS_KNOWN) begin
        entry.state       = MS_KNOWN;
        entry.value       = regs[source].value + imm;
      end else if (regs[source].state == MS_PENDING) begin
        entry.tag   = regs[source].tag;
        entry.delta = regs[source].delta + imm;
      end
      pred.elim_certain  = known == 2 && tracked(uop.rd);
      pred.elim_possible = known >= 1;
      pred.elim_value    = value + imm;
    end
    if (pred.writes_rd) set_rd(uop.rd, entry);

    if (uop.branch) begin
      ckpts[uop.ckpt_id].valid = 1;
      ckpts[uop.ckpt_id].regs = regs;
      foreach (ckpts[uop.ckpt_id].written[i]) ckpts[uop.ckpt_id].written[i] = 0;
    end
    return pred;
  endfunction

endclass
