// ============================================================================
// wd_tb_core.svh  Core model: decode, dispatch, execute, commit, flush
// ============================================================================

class wd_tb_core;

  virtual wd_tb_if vif;
  wd_tb_log        log;
  wd_tb_l2         l2;
  wd_tb_trace      trace;
  wd_model_tracker tracker;
  wd_tb_judge      judge;
  bit              track_all;
  bit              fed;
  bit              stack_cache = 1;

  // Knobs
  int              group_max        = 4;
  int              bubble_pct       = 5;
  int              mispredict_pct   = 0;
  int              wrong_path_max   = 24;
  int              flush_per_10k    = 0;
  int              issue_delay_pct  = 10;
  int              commit_max       = 4;
  int              commit_min       = 0;
  int              alu_latency_max  = 3;
  int              grant_delay_max  = 3;
  int              interrupt_before_grant_pct = 0;
  // Share of uops squashed in a cycle that are still offered for issue in it
  int              squash_issue_pct = 0;
  // Keep decoding while an sfence.vma or satp write waits for done, and
  // let it share its decode group
  bit              decode_in_sfence = 0;
  bit              tlbsys_in_group  = 0;
  int              rob_limit        = 160;
  int              lq_budget        = 0;
  int              sq_budget        = 0;
  bit              elim_enabled     = 1;
  bit              early_enabled    = 1;
  bit              check_d6_hits    = 0;
  // Commit a load at the head in the cycle its result appears, and flush
  // from the next uop in that cycle
  bit              commit_on_result = 0;
  bit              flush_on_result_commit = 0;
  bit              verbose;

  // System state on core_lsu_sys; satp and status writes change it
  wd_sys_t         system;

  // Decode position
  int              next_index;
  bit              on_wrong_path;
  int              wrong_mode;
  int              wrong_left;
  int              wrong_tail;
  int              wrong_pos;
  int              inner_left;
  int              outer_index;
  wd_tb_insn_t     custom_wrong[$];
  longint          pause_until;
  bit              pausing;
  int              d6_checked;
  logic [63:0]     wrong_regs[32];
  bit              wrong_known[32];
  logic [63:0]     decode_regs[32];
  logic [63:0]     commit_regs[32];

  // ROB and rename
  wd_tb_uop        rob[$];
  wd_tb_uop        producer[32];
  wd_tb_uop        by_cycle[longint][$];
  wd_tb_uop        presented[$];
  wd_tb_uop        squashed_now[$];
  wd_tb_uop        recent_squashed[$];
  wd_tb_uop        recent_committed[$];
  int              next_seq;
  int              next_tag;
  bit              ckpt_busy[NUM_CKPTS];
  longint          commit_cycle_by_tag[256];

  // Invalidations in flight and the loads that are owed a replay by them
  bit              strict_replay;
  logic [37:0]     inval_line[int];
  longint          inval_accepted[int];
  longint          inval_offered[int];
  longint          inval_replayed[int];
  int              owed_inval[int];
  longint          lost_until[int];
  int              next_inval;
  int              owed_loads;
  int              owed_committed;
  int              owed_claimed;

  // Snoops due from the trace, sent by the environment
  longint          snoop_due[$];
  logic [37:0]     snoop_due_line[$];
  bit              snoop_due_down[$];

  // Per-cycle decisions
  wd_tb_uop        load_port[NUM_LD_PIPES];
  wd_tb_uop        store_port;
  wd_tb_uop        wb_port[$];
  wd_tb_uop        recover_branch;
  bit              flush_now;
  int              commit_count;
  int              commit_loads;
  int              commit_stores;
  bit              grant_pending;
  longint          grant_at;
  int              grant_tag;
  bit              sfence_open;
  wd_tb_uop        result_commits[$];

  // Hold-off of each OP_TLBSYS uop: its decode cycle S and its end E, -1
  // while open
  int              holdoff_seq[$];
  longint          holdoff_first[$];
  longint          holdoff_last[$];

  // Register port
  bit              reg_read_pending;
  logic [63:0]     reg_read_data;
  bit              reg_read_done;
  wd_reg_req_t     reg_request;
  bit              reg_read_sampled;

  // CTRL writes, each in force from the cycle after its request
  longint          ctrl_from[$];
  bit              ctrl_early[$];
  bit              ctrl_elim[$];

  // Model event log, processed two cycles behind
  wd_model_learn_t learn_log[$];
  longint          recover_log[longint];
  longint          flush_log[longint];
  logic [63:0]     flush_values[longint][4];

  // Measurements
  longint          cycle;
  longint          last_commit_cycle;
  int              committed;
  int              loads_committed;
  int              results;
  int              claims;
  int              claims_by_base[string];
  int              early_by_d6;
  int              early_late;
  int              recoveries;
  int              flushes;
  int              replays;
  int              traps;
  int              interrupts;
  int              nc_grants;
  int              exceptions_checked;
  int              loads_checked;
  int              lost_line_loads;
  int              agent_loads;
  int              claimed_faults;
  int              must_claim_checked;
  int              hit_latency[$];
  int              restart_index = -1;
  int              flush_with_wb;
  int              squashed_issues;
  int              eliminations;
  int              budget_holds;
  int              result_commit_loads;
  int              result_commit_flushes;
  int              result_flush_dropped;
  int              model_ld_all[2];
  int              model_ld_early[2];
  int              model_ld_unknown[2];
  int              model_ld_pending[2];
  int              model_ld_untracked[2];
  int              model_sp[2];
  int              model_sp_early[2];
  int              model_sp_unknown[2];
  int              model_sp_pending[2];
  int              model_maybe_squashed;
  int              model_cross[2];
  int              model_holdoff[2];
  int              correct_loads_by_base[string];
  int              correct_early_by_base[string];

  function new(virtual wd_tb_if vif, wd_tb_log log, bit track_all, bit fed);
    this.vif = vif;
    this.log = log;
    this.track_all = track_all;
    this.fed = fed;
    tracker = new(track_all);
    verbose = $test$plusargs("verbose");
    system = '0;
    system.priv = PRIV_S;
    system.satp = {4'(SATP_SV39), 16'h0001, 44'h000_0004_0000};
    foreach (commit_cycle_by_tag[i]) commit_cycle_by_tag[i] = -1;
  endfunction

  // --------------------------------------------------------------------------
  // Start and reset
  // --------------------------------------------------------------------------

  function void start(wd_tb_trace trace);
    this.trace = trace;
    next_index = 0;
    foreach (decode_regs[i]) begin
      decode_regs[i] = '0;
      commit_regs[i] = '0;
    end
    reset_state();
  endfunction

  // Also used when the block is reset under traffic: restart from the committed point
  function void reset_state();
    rob.delete();
    presented.delete();
    by_cycle.delete();
    foreach (producer[i]) producer[i] = null;
    foreach (ckpt_busy[i]) ckpt_busy[i] = 0;
    next_tag = 0;
    on_wrong_path = 0;
    wrong_mode = 0;
    pausing = 0;
    decode_regs = commit_regs;
    grant_pending = 0;
    sfence_open = 0;
    holdoff_seq.delete();
    holdoff_first.delete();
    holdoff_last.delete();
    learn_log.delete();
    nc_grants = 0;
    snoop_due.delete();
    snoop_due_line.delete();
    snoop_due_down.delete();
    recover_log.delete();
    flush_log.delete();
    tracker.reset();
    reg_read_pending = 0;
    reg_read_sampled = 0;
    reg_request = '0;
    ctrl_from.delete();
    ctrl_early.delete();
    ctrl_elim.delete();
    foreach (load_port[i]) load_port[i] = null;
    store_port = null;
    result_commits.delete();
  endfunction

  function bit finished();
    return next_index >= trace.insns.size() && rob.size() == 0 && presented.size() == 0;
  endfunction

  // --------------------------------------------------------------------------
  // Uop classes
  // --------------------------------------------------------------------------

  static function wd_amo_e amo_function(string op);
    case (op.substr(0, op.len() - 3))
      "amoswap": return AMO_SWAP;
      "amoadd":  return AMO_ADD;
      "amoxor":  return AMO_XOR;
      "amoand":  return AMO_AND;
      "amoor":   return AMO_OR;
      "amomin":  return AMO_MIN;
      "amomax":  return AMO_MAX;
      "amominu": return AMO_MINU;
      default:   return AMO_MAXU;
    endcase
  endfunction

  static function wd_dec_uop_t to_dec(wd_tb_insn_t insn);
    wd_dec_uop_t dec = '0;
    int          length = insn.bits[1:0] == 2'b11 ? 4 : 2;
    dec.valid = 1;
    dec.rd    = gpr_t'(insn.rd);
    dec.rs1   = gpr_t'(insn.rs1);
    dec.rs2   = gpr_t'(insn.rs2);
    dec.imm   = insn.imm[31:0];
    dec.pc    = insn.pc;
    dec.size  = wd_size_e'(insn.size);
    dec.mem_unsigned = !insn.is_signed;
    dec.fp    = insn.fp;
    dec.op    = OP_NONE;
    case (insn.klass)
      "alu": begin
        case (insn.op)
          "addi":  dec.op = OP_ADDI;
          "lui":   dec.op = OP_LUI;
          "auipc": dec.op = OP_AUIPC;
          "add":   dec.op = OP_ADD;
          "sub":   dec.op = OP_SUB;
          "or":    dec.op = OP_OR;
          "xor":   dec.op = OP_XOR;
          "and":   dec.op = OP_AND;
          default: dec.op = OP_OTHER;
        endcase
      end
      "muldiv", "csr": dec.op = OP_OTHER;
      "fpu": begin
        dec.op = insn.op == "fp2int" ? OP_OTHER : OP_NONE;
        dec.fp = 0;
      end
      "load": dec.op = OP_LOAD;
      "store": dec.op = OP_STORE;
      "amo": begin
        dec.op = OP_AMO;
        dec.amo_op = amo_function(insn.op);
      end
      "lr": dec.op = OP_LR;
      "sc": dec.op = OP_SC;
      "fence": dec.op = insn.op == "fence" ? OP_FENCE : OP_NONE;
      "branch": dec.branch = 1;
      "jump": begin
        if (insn.rd != 0) begin
          dec.op  = OP_AUIPC;
          dec.imm = 32'(length);
          dec.rs1 = 0;
        end
        dec.branch = insn.op == "jalr";
      end
      "system": dec.op = insn.op inside {"sfence.vma", "csrw.satp"} ? OP_TLBSYS : OP_NONE;
      default: ;
    endcase
    if (dec.op inside {OP_OTHER, OP_ADDI, OP_LUI, OP_AUIPC, OP_ADD, OP_SUB, OP_OR, OP_XOR,
                       OP_AND} && insn.rd == 0) dec.op = OP_NONE;
    return dec;
  endfunction

  static function logic [63:0] extend(logic [63:0] raw, int size, bit is_signed);
    case (size)
      0: return is_signed ? {{56{raw[7]}}, raw[7:0]} : {56'h0, raw[7:0]};
      1: return is_signed ? {{48{raw[15]}}, raw[15:0]} : {48'h0, raw[15:0]};
      2: return is_signed ? {{32{raw[31]}}, raw[31:0]} : {32'h0, raw[31:0]};
      default: return raw;
    endcase
  endfunction

  static function string base_name(int rs1);
    case (rs1)
      2: return "sp";
      8: return "s0";
      3: return "gp";
      4: return "tp";
      default: return "other";
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Wrong-path uops
  // --------------------------------------------------------------------------

  function wd_tb_insn_t wrong_insn(logic [63:0] pc);
    wd_tb_insn_t insn;
    int          pick = $urandom_range(99);
    int          bases[4] = '{2, 8, 10, 11};
    insn.pc = pc;
    insn.bits = 32'h0000_0013;
    insn.rs2 = 0;
    insn.imm = 0;
    insn.size = 3;
    insn.is_signed = 1;
    insn.fp = 0;
    insn.rd_value = '0;
    insn.address = '0;
    insn.memory_value = '0;
    insn.wb_delay = 0;
    insn.exc_cause = -1;
    insn.exc_tval = '0;
    insn.rd = 10 + $urandom_range(5);
    insn.rs1 = bases[$urandom_range(3)];
    if (pick < 30) begin
      insn.klass = "load";
      insn.op = "ld";
      insn.size = $urandom_range(3);
      insn.imm = 8 * $urandom_range(31) - 64;
      insn.imm = insn.imm & ~((1 << insn.size) - 1);
      if ($urandom_range(19) == 0) insn.rd = 2;
    end else if (pick < 45) begin
      insn.klass = "store";
      insn.op = "sd";
      insn.rd = 0;
      insn.rs2 = 10 + $urandom_range(5);
      insn.imm = 8 * $urandom_range(31) - 64;
    end else if (pick < 60) begin
      insn.klass = "alu";
      insn.op = "addi";
      insn.imm = 16 * $urandom_range(8) - 64;
      if ($urandom_range(3) == 0) begin
        insn.rd = 2;
        insn.rs1 = 2;
      end
    end else if (pick < 70) begin
      insn.klass = "alu";
      insn.op = "add";
      insn.rs2 = 0;
    end else if (pick < 80) begin
      insn.klass = "muldiv";
      insn.op = "mul";
      insn.rs2 = 10 + $urandom_range(5);
      if ($urandom_range(9) == 0) insn.rd = 2;
    end else if (pick < 88) begin
      insn.klass = "alu";
      insn.op = $urandom_range(1) ? "lui" : "auipc";
      insn.rs1 = 0;
      insn.imm = longint'($signed(32'($urandom()) & 32'hffff_f000));
    end else begin
      insn.klass = "branch";
      insn.op = "bne";
      insn.rd = 0;
      insn.rs2 = 10;
    end
    return insn;
  endfunction

  // Functional value of a wrong-path ALU uop from its sources, when known
  static function logic [63:0] alu_value(wd_dec_uop_t dec, logic [63:0] a, logic [63:0] b);
    logic [63:0] imm = {{32{dec.imm[31]}}, dec.imm};
    case (dec.op)
      OP_ADDI:  return a + imm;
      OP_LUI:   return imm;
      OP_AUIPC: return dec.pc + imm;
      OP_ADD:   return a + b;
      OP_SUB:   return a - b;
      OP_OR:    return a | b;
      OP_XOR:   return a ^ b;
      OP_AND:   return a & b;
      default:  return a * b + 64'h9e37_79b9_7f4a_7c15;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------

  function int free_ckpt();
    foreach (ckpt_busy[i]) if (!ckpt_busy[i]) return i;
    return -1;
  endfunction

  function wd_tb_uop make_uop(bit wrong);
    wd_tb_uop uop = new();
    uop.seq = next_seq++;
    uop.wrong_path = wrong;
    if (wrong) begin
      logic [63:0] pc = presented.size() > 0 ? presented[$].insn.pc + 4 :
                        rob.size() > 0 ? rob[$].insn.pc + 4 : 64'h8000_0000;
      if (wrong_mode == 1 && wrong_pos < custom_wrong.size()) begin
        uop.insn = custom_wrong[wrong_pos];
        uop.wrong_pos = wrong_pos;
      end else uop.insn = wrong_insn(pc);
    end else begin
      uop.index = next_index;
      uop.insn = trace.insns[next_index];
      uop.flush_at_commit = trace.flush_at_commit.exists(next_index);
    end
    uop.dec = to_dec(uop.insn);
    if (!wrong && trace.ordering.exists(uop.index)) {uop.dec.aq, uop.dec.rl} = trace.ordering[uop.index];
    return uop;
  endfunction

  // Recently squashed uops with this tag, for error messages
  function string squashed_text(int tag);
    string text = "";
    foreach (recent_committed[i])
      if (int'(recent_committed[i].dec.rob_tag) == tag)
        text = {text, $sformatf(" (committed: %s, address %h)", recent_committed[i].describe(),
                                recent_committed[i].insn.address)};
    foreach (recent_squashed[i])
      if (int'(recent_squashed[i].dec.rob_tag) == tag)
        text = {text, $sformatf(" (squashed in %0d: %s)", recent_squashed[i].squash_cycle,
                                recent_squashed[i].describe())};
    return text;
  endfunction

  function bit decode_stalled();
    if (on_wrong_path) return wrong_mode == 2 ? inner_left <= 0 : wrong_left <= 0;
    if (next_index >= trace.insns.size()) return 1;
    if (trace.pause_before.exists(next_index)) begin
      if (rob.size() > 0) return 1;
      if (!pausing) begin
        pausing = 1;
        pause_until = cycle + 100;
      end
      if (cycle < pause_until) return 1;
    end
    return 0;
  endfunction

  function void build_group();
    int slots;
    if (presented.size() > 0 || holdoff_blocks() || decode_stalled()) return;
    if (!on_wrong_path && trace.group_length.exists(next_index))
      slots = trace.group_length[next_index];
    else begin
      if ($urandom_range(99) < bubble_pct) return;
      slots = $urandom_range(group_max, 1);
    end
    if (over_budget(slots)) begin
      budget_holds++;
      return;
    end
    pausing = 0;
    for (int slot = 0; slot < slots; slot++) begin
      wd_tb_uop uop;
      int       id;
      if (rob.size() + presented.size() >= rob_limit) break;
      if (slot > 0 && (decode_stalled() || !on_wrong_path &&
          (trace.group_length.exists(next_index) || trace.pause_before.exists(next_index))))
        break;
      uop = make_uop(on_wrong_path);
      if (uop.dec.branch) begin
        id = free_ckpt();
        if (id < 0) begin
          next_seq--;
          break;
        end
        uop.dec.ckpt_id = ckpt_id_t'(id);
      end
      // A sfence.vma or satp write decodes alone and ends the group
      if (uop.dec.op == OP_TLBSYS && slot > 0 && !tlbsys_in_group) begin
        next_seq--;
        break;
      end
      accept_into_decode(uop);
      presented.push_back(uop);
      if (uop.dec.op == OP_TLBSYS && !tlbsys_in_group) break;
    end
  endfunction

  // Queue budget
  function void queue_use(output int loads, output int stores);
    loads = commit_loads;
    stores = commit_stores;
    foreach (rob[i]) begin
      if (rob[i].is_load()) loads++;
      if (rob[i].is_sq()) stores++;
    end
  endfunction

  // Entries of uops committed in this cycle count as taken, because the
  // queues can allocate them again only from the next cycle
  function bit over_budget(int slots);
    int loads;
    int stores;
    if (lq_budget == 0 && sq_budget == 0 || on_wrong_path) return 0;
    queue_use(loads, stores);
    for (int slot = 0; slot < slots && next_index + slot < trace.insns.size(); slot++) begin
      wd_dec_uop_t dec;
      if (slot > 0 && (trace.group_length.exists(next_index + slot) ||
                       trace.pause_before.exists(next_index + slot)))
        break;
      dec = to_dec(trace.insns[next_index + slot]);
      if (dec.op == OP_LOAD) loads++;
      if (dec.op inside {OP_STORE, OP_AMO, OP_LR, OP_SC, OP_FENCE}) stores++;
    end
    return lq_budget > 0 && loads > lq_budget || sq_budget > 0 && stores > sq_budget;
  endfunction

  // Sequence state advances when a uop is placed in a group
  function void accept_into_decode(wd_tb_uop uop);
    uop.dec.rob_tag = rob_tag_t'(next_tag);
    commit_cycle_by_tag[next_tag] = -1;
    next_tag = (next_tag + 1) % 256;
    if (uop.dec.branch) ckpt_busy[uop.dec.ckpt_id] = 1;
    uop.ckpt_held = uop.dec.branch;

    uop.src1 = producer[uop.insn.rs1];
    uop.src2 = uop.has_address() || uop.dec.op inside {OP_ADD, OP_SUB, OP_OR, OP_XOR, OP_AND,
               OP_OTHER} ? producer[uop.insn.rs2] : null;
    if (uop.insn.fp && uop.dec.op == OP_STORE) uop.src2 = null;
    if (uop.dec.op inside {OP_LUI, OP_AUIPC}) begin
      uop.src1 = null;
      uop.src2 = null;
    end
    if (uop.wrong_path) begin
      uop.rs1_value = wrong_regs[uop.insn.rs1];
      uop.rs2_value = wrong_regs[uop.insn.rs2];
    end else begin
      uop.rs1_value = decode_regs[uop.insn.rs1];
      uop.rs2_value = uop.dec.op == OP_STORE ? uop.insn.memory_value : decode_regs[uop.insn.rs2];
    end

    if (writes_integer(uop.dec)) producer[uop.insn.rd] = uop;

    if (uop.wrong_path) begin
      if (writes_integer(uop.dec)) wrong_regs[uop.insn.rd] = '0;
      if (wrong_mode == 2) inner_left--;
      else begin
        wrong_left--;
        if (wrong_pos < custom_wrong.size()) wrong_pos++;
        if (uop.dec.branch && trace.inner_mispredict.exists(outer_index) &&
            uop.wrong_pos == trace.inner_mispredict[outer_index] && custom_wrong.size() > 0) begin
          uop.mispredict = 1;
          wrong_mode = 2;
          inner_left = $urandom_range(12, 4);
        end
      end
    end else begin
      if (!(uop.insn.klass inside {"store", "branch"}) && !uop.insn.fp && uop.insn.rd != 0)
        decode_regs[uop.insn.rd] = uop.insn.rd_value;
      next_index++;
      if (uop.dec.branch && (trace.mispredict.exists(uop.index) ||
          mispredict_pct > 0 && $urandom_range(99) < mispredict_pct)) begin
        uop.mispredict = 1;
        on_wrong_path = 1;
        wrong_mode = 1;
        outer_index = uop.index;
        custom_wrong.delete();
        if (trace.wrong_path.exists(uop.index)) custom_wrong = trace.wrong_path[uop.index];
        wrong_pos = 0;
        wrong_tail = trace.mispredict.exists(uop.index) ? trace.mispredict[uop.index] :
                     $urandom_range(wrong_path_max, 1);
        wrong_left = custom_wrong.size() + wrong_tail;
        wrong_regs = decode_regs;
      end
    end
  endfunction

  // A satp write with a destination (csrrw rd, satp) writes rd
  static function bit writes_integer(wd_dec_uop_t dec);
    if (dec.rd == 0) return 0;
    case (dec.op)
      OP_NONE, OP_STORE, OP_FENCE: return 0;
      OP_LOAD: return !dec.fp;
      default: return 1;
    endcase
  endfunction

  function bit holdoff_blocks();
    return sfence_open && !decode_in_sfence;
  endfunction

  // A claim decided in cycle t is held off when an OP_TLBSYS uop has S < t
  // and t <= E (Interface Specification, section 3.7)
  function bit held_off(longint at);
    foreach (holdoff_seq[i])
      if (holdoff_first[i] < at && (holdoff_last[i] < 0 || at <= holdoff_last[i])) return 1;
    return 0;
  endfunction

  function void holdoff_begin(wd_tb_uop uop, longint at);
    while (holdoff_seq.size() > 0 && holdoff_last[0] >= 0 && holdoff_last[0] < at - 16) begin
      void'(holdoff_seq.pop_front());
      void'(holdoff_first.pop_front());
      void'(holdoff_last.pop_front());
    end
    holdoff_seq.push_back(uop.seq);
    holdoff_first.push_back(at);
    holdoff_last.push_back(-1);
  endfunction

  // A done ends the hold-off of every OP_TLBSYS uop decoded before it, and
  // a squash ends that of its own uop
  function void holdoff_done(longint at);
    foreach (holdoff_seq[i])
      if (holdoff_last[i] < 0 && holdoff_first[i] < at) holdoff_last[i] = at;
  endfunction

  function void holdoff_squash(wd_tb_uop uop, longint at);
    foreach (holdoff_seq[i])
      if (holdoff_seq[i] == uop.seq && holdoff_last[i] < 0) holdoff_last[i] = at;
  endfunction

  // EARLY_EN for a claim decided in a cycle, and ELIM_EN for a group with its
  // T2 in a cycle; before any CTRL write the flags set by the test apply
  function bit early_at(longint at);
    bit value = early_enabled;
    foreach (ctrl_from[i]) if (ctrl_from[i] <= at) value = ctrl_early[i];
    return value;
  endfunction

  function bit elim_at(longint at);
    bit value = elim_enabled;
    foreach (ctrl_from[i]) if (ctrl_from[i] <= at) value = ctrl_elim[i];
    return value;
  endfunction

  // --------------------------------------------------------------------------
  // Drive, at the start of a cycle
  // --------------------------------------------------------------------------

  function void drive(longint cycle);
    wd_dec_uop_t [DEC_WIDTH-1:0] group = '0;
    wd_learn_t   [NUM_WB_PORTS-1:0] wb = '0;
    wd_ld_issue_t [NUM_LD_PIPES-1:0] issue = '0;
    wd_st_issue_t store = '0;
    wd_commit_t  commit = '0;
    wd_recover_t recover = '0;
    wd_flush_t   flush = '0;
    int          port = 0;
    this.cycle = cycle;
    squashed_now.delete();
    result_commits.delete();

    // Recovery squashes before anything else is chosen for this cycle
    choose_recovery(cycle);
    if (recover_branch != null) begin
      recover.valid   = 1;
      recover.ckpt_id = recover_branch.dec.ckpt_id;
      recover.rob_tag = recover_branch.dec.rob_tag;
      squash_after(recover_branch, cycle);
    end

    // Commits see this cycle's writebacks, and a flush follows the commits
    choose_writebacks(cycle);
    choose_commits(cycle, commit);
    choose_flush(cycle);
    if (flush_now) begin
      flush.valid = 1;
      flush.sp = commit_regs[2];
      flush.s0 = commit_regs[8];
      flush.gp = commit_regs[3];
      flush.tp = commit_regs[4];
      squash_all(cycle);
    end

    foreach (wb_port[i]) begin
      if (wb_port[i].squashed) continue;
      if (flush.valid) flush_with_wb++;
      wb[port].valid   = 1;
      wb[port].rob_tag = wb_port[i].dec.rob_tag;
      wb[port].rd      = wb_port[i].dec.rd;
      wb[port].value   = wb_port[i].value;
      learn_log.push_back('{cycle, int'(wb_port[i].dec.rob_tag), wb_port[i].value});
      port++;
    end

    if (!recover.valid && !flush.valid) build_group();
    foreach (presented[i]) group[i] = presented[i].dec;

    choose_issue(cycle);
    foreach (load_port[i]) begin
      if (load_port[i] == null) continue;
      issue[i].valid  = 1;
      issue[i].lq_idx = lq_idx_t'(load_port[i].lq_idx);
      issue[i].base   = load_port[i].base_value();
      issue[i].imm    = load_port[i].dec.imm;
    end
    if (store_port != null) begin
      store.valid  = 1;
      store.sq_idx = sq_idx_t'(store_port.sq_idx);
      store.base   = store_port.base_value();
      store.imm    = store_port.dec.imm;
      store.data   = store_port.dec.op == OP_LR ? '0 : store_port.data_value();
    end

    vif.core_lsu_dec_valid_d  = presented.size() > 0;
    vif.core_lsu_dec_uop_d    = group;
    vif.core_lsu_wb           = wb;
    vif.core_lsu_ld_issue     = issue;
    vif.core_lsu_st_issue     = store;
    vif.core_lsu_commit       = commit;
    vif.core_lsu_recover      = recover;
    vif.core_lsu_flush        = flush;
    vif.core_lsu_start_grant  = 0;
    if (grant_pending && cycle >= grant_at) begin
      vif.core_lsu_start_grant = 1;
      grant_pending = 0;
      foreach (rob[i]) if (int'(rob[i].dec.rob_tag) == grant_tag) begin
        logic [63:0] paddr;
        rob[i].granted = 1;
        if (l2 != null && !rob[i].wrong_path) l2.atomic_granted(rob[i].insn, rob[i].dec.op);
        if (wd_tb_ptw::translate(rob[i].wrong_path ? '0 : rob[i].insn.address, paddr) &&
            !wd_tb_ptw::cacheable(paddr)) nc_grants++;
      end
    end
    vif.core_lsu_sfence = '0;
    if (rob.size() > 0 && rob[0].dec.op == OP_TLBSYS && !rob[0].done) begin
      // A satp write puts the new satp on core_lsu_sys with the request
      if (!sfence_open) begin
        if (rob[0].insn.op == "csrw.satp") system.satp = rob[0].insn.address;
        if (!rob[0].wrong_path) wd_tb_ptw::tlbsys_started(rob[0].index);
      end
      vif.core_lsu_sfence.valid      = 1;
      vif.core_lsu_sfence.satp_write = rob[0].insn.op == "csrw.satp";
      vif.core_lsu_sfence.addr_valid = rob[0].insn.op == "sfence.vma" && rob[0].insn.rs1 != 0;
      vif.core_lsu_sfence.vaddr      = rob[0].base_value();
      vif.core_lsu_sfence.asid_valid = rob[0].insn.op == "sfence.vma" && rob[0].insn.rs2 != 0;
      vif.core_lsu_sfence.asid       = rob[0].rs2_value[ASID_W-1:0];
      sfence_open = 1;
    end
    vif.core_lsu_reg_req = reg_request;
    if (reg_request.valid && reg_request.write && reg_request.addr == 8'h00) begin
      ctrl_from.push_back(cycle + 1);
      ctrl_early.push_back(reg_request.wdata[0]);
      ctrl_elim.push_back(reg_request.wdata[1]);
    end
    reg_request = '0;
  endfunction

  // Oldest mispredicted branch that has executed, no earlier than D+7
  function void choose_recovery(longint cycle);
    recover_branch = null;
    foreach (rob[i]) begin
      wd_tb_uop uop = rob[i];
      if (uop.mispredict && !uop.resolved && uop.exec_cycle >= 0 && cycle >= uop.exec_cycle &&
          cycle >= uop.d_cycle + 7) begin
        recover_branch = uop;
        return;
      end
    end
  endfunction

  function void choose_commits(longint cycle, ref wd_commit_t commit);
    int loads = 0;
    int stores = 0;
    int count = 0;
    int limit = $urandom_range(commit_max, commit_min);
    if (limit == 0 && rob.size() > 0 && rob[0].flush_at_commit) limit = 1;
    while (rob.size() > 0 && count < limit) begin
      wd_tb_uop    uop = rob[0];
      logic [63:0] data;
      bit          with_result = commit_on_result && !uop.done && result_on_port(uop, data);
      if (!uop.done && !with_result || uop.replay || uop.dec.branch && !uop.resolved) break;
      if (uop.dec.op == OP_TLBSYS && uop.needs_wb && !uop.wb_sent) break;
      if (with_result) uop.value = data;
      if ((uop.dec.op == OP_TLBSYS || uop.flush_at_commit) && recover_branch != null) break;
      if (uop.exception && recover_branch != null) break;
      if (!uop.wrong_path) check_at_commit(uop);

      // A trapping uop does not commit: the handler returns to the next one
      if (uop.exception) begin
        if (uop.wrong_path)
          log.error("core", $sformatf("wrong-path uop trapped at commit: %s", uop.describe()));
        restart_index = uop.index + 1;
        flush_now = 1;
        traps++;
        break;
      end
      void'(rob.pop_front());
      uop.committed = 1;
      recent_committed.push_back(uop);
      if (recent_committed.size() > 400) void'(recent_committed.pop_front());
      count++;
      committed++;
      last_commit_cycle = cycle;
      if (uop.is_load()) begin
        loads++;
        loads_committed++;
      end
      if (uop.is_sq()) stores++;
      if (l2 != null && !uop.wrong_path && uop.has_address()) l2.store_committed(uop.insn, uop.dec.op);
      if (uop.is_load()) commit_cycle_by_tag[uop.dec.rob_tag] = cycle;
      // A status write (privilege, SUM, MXR) takes effect with its commit flush
      if (!uop.wrong_path && uop.insn.op == "csrw.status") begin
        system.priv = wd_priv_e'(uop.insn.address[1:0]);
        system.sum  = uop.insn.address[2];
        system.mxr  = uop.insn.address[3];
      end
      if (producer[uop.insn.rd] == uop) producer[uop.insn.rd] = null;
      if (!uop.wrong_path && !uop.insn.fp && uop.insn.rd != 0 &&
          !(uop.insn.klass inside {"store", "branch"})) begin
        commit_regs[uop.insn.rd] = uop.insn.rd_value;
        if (uop.is_load()) keep_delivered(uop);
      end
      if (uop.wrong_path)
        log.error("core", $sformatf("wrong-path uop reached commit: %s", uop.describe()));
      if (uop.dec.op == OP_TLBSYS || uop.flush_at_commit) begin
        flush_now = rob.size() > 0 || presented.size() > 0 || next_index < trace.insns.size();
        break;
      end
      if (with_result) begin
        result_commits.push_back(uop);
        result_commit_loads++;
        if (flush_on_result_commit) break;
      end
    end
    commit.ld_count = 3'(loads);
    commit.st_count = 3'(stores);
    commit_loads = loads;
    commit_stores = stores;
    commit.oldest_valid = rob.size() > 0;
    commit.oldest_tag = rob.size() > 0 ? rob[0].dec.rob_tag : '0;
    commit_count = count;
  endfunction

  // A dead load may commit a second-agent value that the trace does not hold.
  // Wrong-path uops can still read its register, and the core computes from
  // delivered values (Interface Specification, section 4.4), so the register
  // takes the delivered value until a younger uop writes it.
  function void keep_delivered(wd_tb_uop load);
    int rd = load.insn.rd;
    if (load.value === load.insn.rd_value) return;
    commit_regs[rd] = load.value;
    foreach (rob[i])
      if (!rob[i].wrong_path && writes_integer(rob[i].dec) && rob[i].insn.rd == rd) return;
    foreach (presented[i])
      if (!presented[i].wrong_path && writes_integer(presented[i].dec) && presented[i].insn.rd == rd)
        return;
    decode_regs[rd] = load.value;
    if (producer[rd] == null) wrong_regs[rd] = load.value;
  endfunction

  // Values and exceptions are checked when the uop reaches commit, since a
  // load may be replayed after giving a stale result
  function void check_at_commit(wd_tb_uop uop);
    logic [63:0] expected;

    // Values formed at T2 may come from a stale load result, whose replay
    // squashes the uop, so they are compared with the trace here
    if (uop.eliminated && uop.elim_value !== uop.insn.rd_value)
      log.error("elim", $sformatf("value %h, trace gives %h: %s", uop.elim_value,
                                  uop.insn.rd_value, uop.describe()));
    if (uop.pred_valid && uop.pred.elim_possible && uop.pred.writes_rd &&
        uop.pred.elim_value !== uop.insn.rd_value)
      log.error("model", $sformatf("model value %h, trace %h: %s", uop.pred.elim_value,
                                   uop.insn.rd_value, uop.describe()));
    if (uop.pred_valid && uop.pred.is_mem && uop.pred.res_possible &&
        uop.pred.vaddr !== uop.insn.address)
      log.error("model", $sformatf("model address %h, trace %h: %s", uop.pred.vaddr,
                                   uop.insn.address, uop.describe()));
    if (uop.insn.exc_cause >= 0) begin
      if (!uop.exception)
        log.error("commit", $sformatf("expected exception %0d missing: %s", uop.insn.exc_cause,
                                      uop.describe()));
      else if (uop.exc_cause != uop.insn.exc_cause || uop.exc_tval !== uop.insn.exc_tval)
        log.error("commit", $sformatf("exception %0d tval %h, expected %0d tval %h: %s",
                                      uop.exc_cause, uop.exc_tval, uop.insn.exc_cause,
                                      uop.insn.exc_tval, uop.describe()));
      else exceptions_checked++;
      return;
    end
    if (uop.exception) begin
      log.error("commit", $sformatf("exception %0d tval %h: %s", uop.exc_cause, uop.exc_tval,
                                    uop.describe()));
      return;
    end
    if (!uop.is_load()) return;
    if (uop.claimed) check_claim_overlap(uop);
    check_owed_replay(uop);
    if (uop.inval_cycle >= 0 && cycle > lost_until[uop.seq])
      log.error("order", $sformatf("load performed before the invalidation of its line in %0d committed in %0d without replay, after %0d: %s",
                                   uop.inval_cycle, cycle, lost_until[uop.seq], uop.describe()));
    lost_until.delete(uop.seq);
    if (!agent_expected(uop, expected)) return;
    expected = uop.insn.fp ? expected : extend(expected, uop.insn.size, uop.insn.is_signed);
    if (uop.insn.fp && uop.insn.size == 2) expected = {32'hffff_ffff, expected[31:0]};
    if (uop.value !== expected) begin
      logic [43:0] paddr;
      string       history = "";
      if (l2 != null && wd_tb_l2::physical(uop.insn.address, paddr) &&
          l2.memory.agent_written(64'(paddr)))
        history = $sformatf(" (committed in %0d; %s)", cycle, l2.memory.agent_history(64'(paddr)));
      log.error("result", $sformatf("data %h, expected %h at %h (%s, D+%0d)%s: %s", uop.value,
                                    expected, uop.insn.address, uop.claimed ? "early" : "back end",
                                    uop.result_cycle - uop.d_cycle, history, uop.describe()));
    end else loads_checked++;
  endfunction

  // A judge that saw an outcome the trace did not assume sets the value a
  // later load of the trace must return, in the trace and in every live uop
  function void expect_load(int index, logic [63:0] raw);
    wd_tb_insn_t insn = trace.insns[index];
    logic [63:0] value = insn.fp ? raw : extend(raw, insn.size, insn.is_signed);
    trace.insns[index].memory_value = raw;
    trace.insns[index].rd_value = value;
    foreach (rob[i])
      if (rob[i].index == index && !rob[i].wrong_path) begin
        rob[i].insn.memory_value = raw;
        rob[i].insn.rd_value = value;
      end
    foreach (presented[i])
      if (presented[i].index == index && !presented[i].wrong_path) begin
        presented[i].insn.memory_value = raw;
        presented[i].insn.rd_value = value;
      end
  endfunction

  // Raw load bytes: the trace, with each doubleword the second agent wrote
  // taken as a value legal in the commit cycle. A load reads each line once,
  // so doublewords of one line must come from one snapshot of it.
  function bit agent_expected(wd_tb_uop uop, output logic [63:0] raw);
    logic [43:0] words[$];
    logic [63:0] values[2][$];
    longint      held_from[2][$];
    longint      held_until[2][$];
    int          choice[2] = '{0, 0};
    bit          found = 0;
    raw = uop.insn.memory_value;
    if (l2 == null) return 1;

    // Legal values of each doubleword read
    for (int b = 0; b < (1 << uop.insn.size); b++) begin
      logic [43:0] paddr;
      if (!wd_tb_l2::physical(uop.insn.address + 64'(b), paddr)) continue;
      if (!l2.memory.agent_written(64'(paddr))) continue;
      if (words.size() > 0 && words[$] == {paddr[43:3], 3'b000}) continue;
      words.push_back({paddr[43:3], 3'b000});
      if (!l2.memory.agent_value_at_commit(64'(paddr), cycle, values[words.size()-1],
                                           held_from[words.size()-1], held_until[words.size()-1])) begin
        log.error("order", $sformatf("load committed in %0d while its line was given up for a second-agent write (%s); it must have been replayed: %s",
                                     cycle, l2.memory.agent_history(64'(paddr)), uop.describe()));
        return 0;
      end
    end
    if (words.size() == 0) return 1;
    agent_loads++;

    // The first consistent choice that gives every byte delivered, else the
    // newest values, which are always consistent
    if (words.size() == 1) values[1].push_back('0);
    for (int i = 0; i < values[0].size() && !found; i++)
      for (int j = 0; j < values[1].size() && !found; j++) begin
        if (words.size() == 2 && words[0][43:6] == words[1][43:6] &&
            (held_from[0][i] > held_from[1][j] ? held_from[0][i] : held_from[1][j]) >=
            (held_until[0][i] < held_until[1][j] ? held_until[0][i] : held_until[1][j]))
          continue;
        if (agent_bytes_agree(uop, words[0], values[0][i]) &&
            (words.size() == 1 || agent_bytes_agree(uop, words[1], values[1][j]))) begin
          choice = '{i, j};
          found = 1;
        end
      end

    for (int b = 0; b < (1 << uop.insn.size); b++) begin
      logic [43:0] paddr;
      if (!wd_tb_l2::physical(uop.insn.address + 64'(b), paddr)) continue;
      foreach (words[w])
        if (words[w] == {paddr[43:3], 3'b000}) raw[8*b+:8] = values[w][choice[w]][8*paddr[2:0]+:8];
    end
    return 1;
  endfunction

  // Whether every byte the load delivered from this doubleword matches value
  function bit agent_bytes_agree(wd_tb_uop uop, logic [43:0] word, logic [63:0] value);
    for (int b = 0; b < (1 << uop.insn.size); b++) begin
      logic [43:0] paddr;
      if (!wd_tb_l2::physical(uop.insn.address + 64'(b), paddr)) continue;
      if (paddr[43:3] != word[43:3]) continue;
      if (uop.value[8*b+:8] !== value[8*paddr[2:0]+:8]) return 0;
    end
    return 1;
  endfunction

  // A load whose every byte an older store in the store queue or the commit
  // buffer writes may be served by forwarding alone. It reads no line, so an
  // invalidation or eviction owes it nothing.
  function bit may_forward(wd_tb_uop load);
    for (int b = 0; b < (1 << load.insn.size); b++) begin
      logic [63:0] address = load.insn.address + 64'(b);
      bit          covered = 0;
      foreach (recent_committed[i]) begin
        wd_tb_uop store = recent_committed[i];
        if (store.dec.op != OP_STORE || store.wrong_path) continue;
        if (address >= store.insn.address && address < store.insn.address + 64'(1 << store.insn.size))
          covered = 1;
      end
      foreach (rob[i]) begin
        wd_tb_uop store = rob[i];
        if (store.seq >= load.seq) break;
        if (store.dec.op != OP_STORE || store.wrong_path) continue;
        if (address >= store.insn.address && address < store.insn.address + 64'(1 << store.insn.size))
          covered = 1;
      end
      if (!covered) return 0;
    end
    return 1;
  endfunction

  // A load that overlaps an older store may be replayed when that store
  // resolves, whatever happens to its line. A store completed before the
  // load was decoded resolved before it too.
  function bit store_may_replay(wd_tb_uop load);
    wd_tb_uop older[$];
    foreach (recent_committed[i]) older.push_back(recent_committed[i]);
    foreach (rob[i]) if (rob[i].seq < load.seq) older.push_back(rob[i]);
    foreach (older[i]) begin
      wd_tb_uop store = older[i];
      if (!store.has_address() || store.wrong_path) continue;
      if (store.done && store.done_cycle < load.d_cycle) continue;
      if (store.insn.address < load.insn.address + 64'(1 << load.insn.size) &&
          load.insn.address < store.insn.address + 64'(1 << store.insn.size))
        return 1;
    end
    return 0;
  endfunction

  static function bit load_line(wd_tb_uop uop, logic [37:0] line);
    logic [43:0] first;
    logic [43:0] last;
    if (!wd_tb_l2::physical(uop.insn.address, first)) return 0;
    if (!wd_tb_l2::physical(uop.insn.address + 64'((1 << uop.insn.size) - 1), last)) return 0;
    return first[43:6] == line || last[43:6] == line;
  endfunction

  // An invalidation accepted by the L1 owes a replay to every load of its
  // line that performed before it and is still uncommitted
  function int inval_start(logic [37:0] line, longint cycle);
    int id = next_inval++;
    foreach (inval_accepted[old]) if (inval_accepted[old] < cycle - 2000) begin
      inval_line.delete(old);
      inval_accepted.delete(old);
      inval_offered.delete(old);
      inval_replayed.delete(old);
    end
    inval_line[id] = line;
    inval_accepted[id] = cycle;
    inval_offered[id] = -1;
    inval_replayed[id] = -1;
    foreach (rob[i]) begin
      wd_tb_uop uop = rob[i];
      if (!uop.is_load() || !uop.result_seen || uop.exception || uop.wrong_path) continue;
      if (uop.result_cycle >= cycle || owed_inval.exists(uop.seq) || !load_line(uop, line)) continue;
      if (may_forward(uop)) continue;
      owed_inval[uop.seq] = id;
      owed_loads++;
      if (uop.claimed) owed_claimed++;
    end
    return id;
  endfunction

  function void inval_answer_offered(int id, longint cycle);
    if (inval_offered.exists(id) && inval_offered[id] < 0) inval_offered[id] = cycle;
  endfunction

  // The invalidation reaches the load queue no later than two cycles before
  // the first replay of its line, and at least a cycle before its answer
  // is offered, but never before it is accepted. A load owed a replay may
  // still commit up to two cycles after that report.
  function void check_owed_replay(wd_tb_uop uop);
    int     id;
    longint reported = -1;
    if (!owed_inval.exists(uop.seq)) return;
    id = owed_inval[uop.seq];
    owed_inval.delete(uop.seq);
    if (!inval_line.exists(id)) return;
    if (inval_replayed[id] >= 0)
      reported = inval_replayed[id] - 2 < inval_accepted[id] ? inval_accepted[id] : inval_replayed[id] - 2;
    if (inval_offered[id] >= 0 && (reported < 0 || inval_offered[id] - 1 < reported))
      reported = inval_offered[id] - 1;
    if (reported < 0 || cycle <= reported + 2) begin
      owed_committed++;
      return;
    end
    if (strict_replay)
      log.error("order", $sformatf("load owed a replay by the invalidation of line %h (accepted %0d, reported by %0d) committed in %0d with its data: %s",
                                   inval_line[id], inval_accepted[id], reported, cycle, uop.describe()));
  endfunction

  // Every load of a line the L1 loses that performed before the loss and is
  // still uncommitted after the cycle that follows the first offer of the
  // answer or notice must be replayed
  function void line_lost(logic [37:0] line, longint cycle, longint offered);
    foreach (rob[i]) begin
      wd_tb_uop    uop = rob[i];
      logic [63:0] paddr;
      if (!uop.is_load() || !uop.result_seen || uop.exception || uop.wrong_path) continue;
      if (uop.result_cycle >= cycle || uop.inval_cycle >= 0) continue;
      if (!wd_tb_ptw::translate(uop.insn.address, paddr)) continue;
      if (paddr[43:6] != line && (paddr + 64'((1 << uop.insn.size) - 1)) >> 6 != 64'(line)) continue;
      if (may_forward(uop)) continue;
      uop.inval_cycle = cycle;
      lost_until[uop.seq] = offered < 0 ? cycle : offered + 1;
      lost_line_loads++;
    end
  endfunction

  // A load result on a port in this cycle. The port is read before this
  // cycle's inputs are driven: its valid comes from flops and is masked only
  // by a recovery or flush, and neither kills the result of a load that is
  // older than the branch or that commits in the cycle.
  function bit result_on_port(wd_tb_uop uop, output logic [63:0] data);
    wd_result_t [NUM_RESULTS-1:0] result = vif.lsu_core_result;
    data = '0;
    if (!uop.is_load() || uop.result_seen || uop.wrong_path) return 0;
    foreach (result[p])
      if (result[p].valid && !result[p].exc && int'(result[p].rob_tag) == int'(uop.dec.rob_tag) &&
          int'(result[p].lq_idx) == uop.lq_idx) begin
        data = result[p].data;
        return 1;
      end
    return 0;
  endfunction

  function void choose_flush(longint cycle);
    if (flush_now || recover_branch != null || rob.size() == 0) return;
    if (rob[0].granted) return;

    // Flush in the cycle a load commits with its result; younger loads whose
    // results are on the ports now must lose them
    if (flush_on_result_commit && result_commits.size() > 0 && !grant_pending && !sfence_open &&
        !rob[0].wrong_path) begin
      foreach (rob[i]) begin
        logic [63:0] data;
        if (result_on_port(rob[i], data)) result_flush_dropped++;
      end
      result_commit_flushes++;
      flush_now = 1;
      return;
    end

    // An interrupt may be taken while a start request waits for its grant
    if (grant_pending && !rob[0].wrong_path && $urandom_range(99) < interrupt_before_grant_pct) begin
      flush_now = 1;
      interrupts++;
      return;
    end
    if (grant_pending || sfence_open) return;
    if (rob[0].replay) begin
      flush_now = 1;
      replays++;
      return;
    end
    if (flush_per_10k > 0 && $urandom_range(9999) < flush_per_10k && !rob[0].wrong_path)
      flush_now = 1;
  endfunction

  function void choose_writebacks(longint cycle);
    wb_port.delete();
    foreach (rob[i]) begin
      wd_tb_uop uop = rob[i];
      bit       executes;
      if (uop.squashed || uop.d_cycle < 0) continue;
      if (cycle < uop.d_cycle + 6 && uop.wb_at < 0) continue;
      executes = uop.dec.branch && !uop.resolved || uop.needs_wb && !uop.eliminated && !uop.wb_sent;
      if (!executes) continue;
      if (uop.exec_cycle < 0) begin
        if (!uop.sources_ready()) continue;
        uop.exec_cycle = uop.wb_at >= 0 ? uop.wb_at :
                         cycle + longint'($urandom_range(alu_latency_max, 1));
      end
      if (cycle < uop.exec_cycle) continue;
      if (uop.needs_wb && !uop.eliminated && !uop.wb_sent) begin
        if (wb_port.size() >= NUM_WB_PORTS) continue;
        // A trackable uop fed by stale load data computes from what it was
        // given, as a real core would, until the replay squashes it
        uop.value = uop.wrong_path || uop.trackable && stale_source(uop) ?
                    alu_value(uop.dec, uop.base_value(), uop.data_value()) : uop.insn.rd_value;
        uop.wb_sent = 1;
        wb_port.push_back(uop);
        // An sfence.vma or satp write completes with its sfence done
        if (uop.dec.op != OP_TLBSYS) complete(uop, cycle);
      end
      if (uop.dec.branch && !uop.mispredict && !uop.resolved) resolve(uop);
      if (!uop.needs_wb || uop.eliminated) complete(uop, cycle);
    end
  endfunction

  static function bit stale_value(wd_tb_uop source);
    return source != null && !source.wrong_path && source.value !== source.insn.rd_value;
  endfunction

  static function bit stale_source(wd_tb_uop uop);
    return stale_value(uop.src1) || stale_value(uop.src2);
  endfunction

  function void complete(wd_tb_uop uop, longint cycle);
    if (uop.done) return;
    uop.done = 1;
    uop.done_cycle = cycle;
  endfunction

  function void resolve(wd_tb_uop uop);
    uop.resolved = 1;
    if (uop.ckpt_held) begin
      ckpt_busy[uop.dec.ckpt_id] = 0;
      uop.ckpt_held = 0;
    end
  endfunction

  // A uop squashed in this cycle may still be offered, and if it is taken the
  // block discards it (Interface Specification, section 3.3)
  function bit drop_squashed(wd_tb_uop uop, longint cycle);
    if (uop == null || !uop.squashed) return 0;
    if (squash_issue_pct == 0 || uop.squash_cycle != cycle) return 1;
    return $urandom_range(99) >= squash_issue_pct;
  endfunction

  function void choose_issue(longint cycle);
    wd_tb_uop candidates[$] = rob;
    int       port = 0;
    foreach (load_port[i]) if (drop_squashed(load_port[i], cycle)) load_port[i] = null;
    if (drop_squashed(store_port, cycle)) store_port = null;

    // The core may have picked a uop before it saw this cycle's squash
    if (squash_issue_pct > 0)
      foreach (squashed_now[i])
        if (squashed_now[i].d_cycle >= 0 && $urandom_range(99) < squash_issue_pct)
          candidates.push_back(squashed_now[i]);

    foreach (candidates[i]) begin
      wd_tb_uop uop = candidates[i];
      bit       taken = 0;
      if (!uop.is_load() || uop.issued || uop.claimed || !uop.claim_seen) continue;
      if (cycle < uop.d_cycle + 6 || !uop.sources_ready()) continue;
      foreach (load_port[p]) if (load_port[p] == uop) taken = 1;
      if (taken) continue;
      if ($urandom_range(99) < issue_delay_pct) continue;
      while (port < NUM_LD_PIPES && load_port[port] != null) port++;
      if (port >= NUM_LD_PIPES) break;
      load_port[port] = uop;
    end
    if (store_port == null) begin
      foreach (candidates[i]) begin
        wd_tb_uop uop = candidates[i];
        if (!uop.has_address() || uop.issued || cycle < uop.d_cycle + 6) continue;
        if (!uop.sources_ready() || $urandom_range(99) < issue_delay_pct) continue;
        store_port = uop;
        break;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Squash
  // --------------------------------------------------------------------------

  function void mark_squashed(wd_tb_uop uop, longint cycle);
    squashed_now.push_back(uop);
    recent_squashed.push_back(uop);
    if (recent_squashed.size() > 300) void'(recent_squashed.pop_front());
    uop.squashed = 1;
    uop.squash_cycle = cycle;
    if (uop.ckpt_held) begin
      ckpt_busy[uop.dec.ckpt_id] = 0;
      uop.ckpt_held = 0;
    end
    if (uop.dec.op == OP_TLBSYS) holdoff_squash(uop, cycle);
  endfunction

  function void squash_after(wd_tb_uop branch, longint cycle);
    if (verbose) log.info("core", $sformatf("recover to %s", branch.describe()));
    while (rob.size() > 0 && rob[$].seq > branch.seq) mark_squashed(rob.pop_back(), cycle);
    foreach (presented[i]) mark_squashed(presented[i], cycle);
    presented.delete();
    next_seq = branch.seq + 1;
    next_tag = (int'(branch.dec.rob_tag) + 1) % 256;
    if (branch.wrong_path) begin
      wrong_mode = 1;
      wrong_pos = branch.wrong_pos + 1;
      wrong_left = custom_wrong.size() - wrong_pos + wrong_tail;
    end else begin
      on_wrong_path = 0;
      wrong_mode = 0;
      next_index = branch.index + 1;
    end
    resolve(branch);
    if (!branch.needs_wb || branch.eliminated || branch.wb_sent) complete(branch, cycle);
    rebuild_producers();
    recover_log[cycle] = branch.dec.ckpt_id;
    recoveries++;
  endfunction

  function void squash_all(longint cycle);
    int restart = -1;
    if (restart_index >= 0) restart = restart_index;
    restart_index = -1;
    foreach (rob[i]) if (restart < 0 && !rob[i].wrong_path) restart = rob[i].index;
    foreach (presented[i]) if (restart < 0 && !presented[i].wrong_path) restart = presented[i].index;
    foreach (rob[i]) mark_squashed(rob[i], cycle);
    foreach (presented[i]) mark_squashed(presented[i], cycle);
    rob.delete();
    presented.delete();
    foreach (producer[i]) producer[i] = null;
    if (restart >= 0) next_index = restart;
    decode_regs = commit_regs;
    on_wrong_path = 0;
    wrong_mode = 0;
    next_tag = 0;
    sfence_open = 0;
    grant_pending = 0;
    flush_log[cycle] = 1;
    flush_values[cycle] = '{commit_regs[2], commit_regs[8], commit_regs[3], commit_regs[4]};
    flushes++;
    flush_now = 0;
  endfunction

  function void rebuild_producers();
    foreach (producer[i]) producer[i] = null;
    foreach (rob[i]) if (writes_integer(rob[i].dec)) producer[rob[i].insn.rd] = rob[i];
    foreach (wrong_regs[i]) wrong_regs[i] = decode_regs[i];
  endfunction


  function wd_tb_uop find_live(int tag);
    foreach (rob[i]) if (int'(rob[i].dec.rob_tag) == tag) return rob[i];
    return null;
  endfunction

  // --------------------------------------------------------------------------
  // Sample, at the end of a cycle
  // --------------------------------------------------------------------------

  function void sample(longint cycle);
    wd_alloc_t [DEC_WIDTH-1:0] alloc = vif.lsu_core_alloc_d;

    if ((vif.core_lsu_recover.valid || vif.core_lsu_flush.valid) && vif.lsu_core_dec_ready_d)
      log.error("decode", "decode ready high in a recovery or flush cycle");

    // Decode handshake
    if (vif.core_lsu_dec_valid_d && vif.lsu_core_dec_ready_d) begin
      foreach (presented[i]) begin
        wd_tb_uop uop = presented[i];
        uop.d_cycle = cycle;
        if (uop.insn.wb_delay > 0) uop.wb_at = cycle + (uop.insn.wb_delay < 6 ? 6 : uop.insn.wb_delay);
        uop.trackable = uop.dec.op inside {OP_ADDI, OP_LUI, OP_AUIPC, OP_ADD, OP_SUB, OP_OR,
                                           OP_XOR, OP_AND};
        uop.needs_wb = writes_integer(uop.dec) && !(uop.dec.op inside {OP_LOAD, OP_AMO, OP_LR,
                                                                         OP_SC});
        if (uop.is_load()) begin
          if (!alloc[i].ld_valid) log.error("alloc", $sformatf("no LQ index for %s", uop.describe()));
          uop.has_lq = 1;
          uop.lq_idx = int'(alloc[i].lq_idx);
          foreach (rob[r]) if (rob[r].has_lq && rob[r].lq_idx == uop.lq_idx && !rob[r].committed)
            log.error("alloc", $sformatf("LQ index %0d given twice", uop.lq_idx));
        end else if (alloc[i].ld_valid) log.error("alloc", $sformatf("LQ index for non-load %s", uop.describe()));
        if (uop.is_sq()) begin
          if (!alloc[i].st_valid) log.error("alloc", $sformatf("no SQ index for %s", uop.describe()));
          uop.has_sq = 1;
          uop.sq_idx = int'(alloc[i].sq_idx);
          foreach (rob[r]) if (rob[r].has_sq && rob[r].sq_idx == uop.sq_idx && !rob[r].committed)
            log.error("alloc", $sformatf("SQ index %0d given twice", uop.sq_idx));
        end else if (alloc[i].st_valid) log.error("alloc", $sformatf("SQ index for non-SQ uop %s", uop.describe()));
        // A fence completes on the store-completion port, not at decode
        if (uop.dec.op == OP_NONE && !uop.dec.branch) complete(uop, cycle);
        if (uop.dec.op == OP_TLBSYS) holdoff_begin(uop, cycle);
        if (!uop.wrong_path && trace.snoop_delay.exists(uop.index)) begin
          snoop_due.push_back(cycle + longint'(trace.snoop_delay[uop.index]));
          snoop_due_line.push_back(trace.snoop_line[uop.index]);
          snoop_due_down.push_back(trace.snoop_down[uop.index]);
        end
        rob.push_back(uop);
        by_cycle[cycle].push_back(uop);
      end
      presented.delete();
    end

    sample_elim(cycle);
    sample_claims(cycle);
    sample_issue(cycle);
    sample_results(cycle);
    sample_store_done(cycle);
    sample_replay_and_start(cycle);
    if (vif.lsu_core_sfence_done) begin
      if (rob.size() == 0 || rob[0].dec.op != OP_TLBSYS || !sfence_open)
        log.error("core", "sfence done with no request");
      else begin
        if (verbose) log.info("core", "sfence done");
        complete(rob[0], cycle);
        sfence_open = 0;
        holdoff_done(cycle);
      end
    end
    if (reg_read_pending && vif.lsu_core_reg_rsp.valid) begin
      reg_read_data = vif.lsu_core_reg_rsp.rdata;
      reg_read_done = 1;
      reg_read_pending = 0;
    end

    // Read data in exactly the cycle after each read, and never after a write
    if (vif.lsu_core_reg_rsp.valid !== reg_read_sampled)
      log.error("regs", $sformatf("register response valid %0d, read in the cycle before %0d",
                                  vif.lsu_core_reg_rsp.valid, reg_read_sampled));
    reg_read_sampled = vif.core_lsu_reg_req.valid && !vif.core_lsu_reg_req.write;

    model_step(cycle);
    by_cycle.delete(cycle - 40);
  endfunction

  function void sample_elim(longint cycle);
    wd_elim_t [DEC_WIDTH-1:0] elim = vif.lsu_core_elim_t2;
    foreach (elim[i]) begin
      wd_tb_uop uop;
      bit       late;
      if (!elim[i].valid) continue;
      uop = find_in_group(cycle - 2, int'(elim[i].rob_tag), late);
      if (late) continue;
      if (uop == null) begin
        log.error("elim", $sformatf("elimination for tag %0d not decoded at D-2", elim[i].rob_tag));
        continue;
      end
      if (!uop.trackable) log.error("elim", $sformatf("eliminated an untrackable uop %s", uop.describe()));
      if (elim[i].rd != uop.dec.rd) log.error("elim", $sformatf("rd %0d for %s", elim[i].rd, uop.describe()));
      if (!elim_at(cycle)) log.error("elim", $sformatf("elimination while ELIM_EN is clear: %s", uop.describe()));
      uop.eliminated = 1;
      uop.elim_value = elim[i].value;
      uop.value = elim[i].value;
      eliminations++;
      complete(uop, cycle);
    end
  endfunction

  function string group_text(longint d_cycle);
    string text = "group:";
    if (by_cycle.exists(d_cycle))
      foreach (by_cycle[d_cycle][i])
        text = {text, $sformatf(" %0d%s", by_cycle[d_cycle][i].dec.rob_tag,
                                by_cycle[d_cycle][i].squashed ? "(squashed)" : "")};
    return text;
  endfunction

  // A report in the cycle of a squash may name a squashed uop; it is ignored
  function wd_tb_uop find_in_group(longint d_cycle, int tag, output bit late);
    late = 0;
    if (!by_cycle.exists(d_cycle)) return null;
    foreach (by_cycle[d_cycle][i]) begin
      wd_tb_uop uop = by_cycle[d_cycle][i];
      if (int'(uop.dec.rob_tag) != tag) continue;
      if (!uop.squashed) return uop;
      if (uop.squash_cycle == cycle) late = 1;
    end
    return null;
  endfunction

  function void sample_claims(longint cycle);
    wd_claim_t [DEC_WIDTH-1:0] claim = vif.lsu_core_claim_d4;
    foreach (claim[i]) begin
      wd_tb_uop uop;
      bit       late;
      if (!claim[i].valid) continue;
      uop = find_in_group(cycle - 4, int'(claim[i].rob_tag), late);
      if (late) continue;
      if (uop == null) begin
        log.error("claim", $sformatf("claim report for tag %0d not decoded at D-4 (%s)",
                                     claim[i].rob_tag, group_text(cycle - 4)));
        continue;
      end
      if (!uop.is_load()) log.error("claim", $sformatf("claim report for non-load %s", uop.describe()));
      if (int'(claim[i].lq_idx) != uop.lq_idx)
        log.error("claim", $sformatf("LQ index %0d, allocated %0d", claim[i].lq_idx, uop.lq_idx));
      if (uop.claim_seen) log.error("claim", $sformatf("second claim report for %s", uop.describe()));
      uop.claim_seen = 1;
      uop.claimed = claim[i].claimed;
      if (!uop.wrong_path && trace.must_claim_from >= 0 && uop.index >= trace.must_claim_from &&
          early_at(cycle)) begin
        must_claim_checked++;
        if (!uop.claimed) log.error("claim", $sformatf("load not claimed: %s", uop.describe()));
      end
      if (uop.claimed) begin
        claims++;
        claims_by_base[base_name(uop.insn.rs1)]++;
        check_claim(uop);
      end
    end
    if (by_cycle.exists(cycle - 4))
      foreach (by_cycle[cycle-4][i]) begin
        wd_tb_uop uop = by_cycle[cycle-4][i];
        if (uop.is_load() && !uop.squashed && !uop.claim_seen) begin
          log.error("claim", $sformatf("no claim report at D+4 for %s", uop.describe()));
          uop.claim_seen = 1;
        end
      end
  endfunction

  // Necessary conditions of a claim that the testbench can see. With the
  // disambiguator an LR counts as a load: a younger load of its word may be
  // claimed, and a snoop before the load commits replays it. Without it an
  // LR in flight is a store in flight like any other.
  function void check_claim(wd_tb_uop uop);
    if (!early_at(cycle)) log.error("claim", $sformatf("claim with EARLY_EN clear: %s", uop.describe()));
    if (held_off(cycle))
      log.error("claim", $sformatf("claim during TLB hold-off: %s", uop.describe()));
    foreach (rob[i]) begin
      wd_tb_uop older = rob[i];
      logic [63:0] start;
      int          length;
      if (older.seq >= uop.seq) break;
      if (!older.has_address() || older.committed) continue;
      if (!fed) begin
        log.error("claim", $sformatf("claim with an older store in flight (FED off): %s", uop.describe()));
        break;
      end
      if (older.dec.op == OP_LR) continue;
      if (older.wrong_path || uop.wrong_path) continue;
      uop.claim_stores.push_back(older);
    end
  endfunction

  // The address of a claim is the one the reference model forms at T2. A
  // base that is KNOWN from a learned load value keeps that value through
  // every addi chained on it, stale or not, so neither the trace address nor
  // the base producer's own value gives the block's address.
  function void check_claim_address(wd_tb_uop uop, logic [63:0] vaddr);
    logic [63:0] paddr;
    int          bytes = 1 << uop.insn.size;
    if (vaddr[63:6] != (vaddr + 64'(bytes - 1)) >> 6)
      log.error("claim", $sformatf("claimed a line-crossing load at %h (model address at T2): %s",
                                   vaddr, uop.describe()));
    if (!wd_tb_ptw::translate(vaddr, paddr))
      log.error("claim", $sformatf("claimed a load to an unmapped page at %h: %s", vaddr,
                                   uop.describe()));
    else if (!wd_tb_ptw::cacheable(paddr))
      log.error("claim", $sformatf("claimed a non-cacheable load at %h: %s", vaddr, uop.describe()));
  endfunction

  // The claim's overlap rule is judged at commit against the trace addresses
  // of the stores that were in flight at D+4. A claim before commit may use an
  // address formed from a stale load result, and then the load never commits.
  function void check_claim_overlap(wd_tb_uop uop);
    int bytes = 1 << uop.insn.size;
    foreach (uop.claim_stores[i]) begin
      wd_tb_uop    older = uop.claim_stores[i];
      logic [63:0] start = older.insn.address;
      int          length = 1 << older.insn.size;
      if (older.wrong_path || older.squashed) continue;
      if (start < uop.insn.address + 64'(bytes) && uop.insn.address < start + 64'(length))
        log.error("claim", $sformatf("claimed %s over older overlapping store %s", uop.describe(),
                                     older.describe()));
    end
  endfunction

  function void sample_issue(longint cycle);
    foreach (load_port[i]) begin
      if (load_port[i] == null) continue;
      if (vif.lsu_core_ld_issue_ready[i]) begin
        if (load_port[i].squashed) squashed_issues++;
        load_port[i].issued = 1;
        load_port[i].issue_cycle = cycle;
        load_port[i] = null;
      end
    end
    if (store_port != null && vif.lsu_core_st_issue_ready) begin
      if (store_port.squashed) squashed_issues++;
      store_port.issued = 1;
      store_port.issue_cycle = cycle;
      store_port = null;
    end
  endfunction

  function void sample_results(longint cycle);
    wd_result_t [NUM_RESULTS-1:0] result = vif.lsu_core_result;
    foreach (result[p]) begin
      wd_tb_uop    uop;
      logic [63:0] expected;
      if (!result[p].valid) continue;
      uop = find_live(int'(result[p].rob_tag));
      foreach (result_commits[i])
        if (uop == null && result_commits[i].dec.rob_tag == result[p].rob_tag) begin
          uop = result_commits[i];
          if (result[p].exc || result[p].data !== uop.value)
            log.error("result", $sformatf("port %0d result %h (exc %0d) differs from the one committed with it, %h: %s",
                                          p, result[p].data, result[p].exc, uop.value, uop.describe()));
        end
      if (uop == null || !uop.is_load()) begin
        log.error("result", $sformatf("port %0d result for tag %0d with no live load%s", p,
                                      result[p].rob_tag, squashed_text(int'(result[p].rob_tag))));
        continue;
      end
      if (int'(result[p].lq_idx) != uop.lq_idx)
        log.error("result", $sformatf("LQ index %0d for %s (allocated %0d)", result[p].lq_idx,
                                      uop.describe(), uop.lq_idx));
      if (uop.result_seen) log.error("result", $sformatf("second result for %s", uop.describe()));
      // Ports 0 and 1 carry early stack-cache hits only, in D+6
      if (p < 2 && !uop.claimed)
        log.error("result", $sformatf("early port %0d result for unclaimed %s", p, uop.describe()));
      if (p < 2 && (!stack_cache || !(uop.dec.rs1 inside {2, 8}) || cycle < uop.d_cycle + 6))
        log.error("result", $sformatf("early port %0d result at D+%0d that is not a stack-cache hit: %s",
                                      p, cycle - uop.d_cycle, uop.describe()));
      if (!uop.claimed && (!uop.issued || cycle < uop.issue_cycle + 4))
        log.error("result", $sformatf("result before I+4 for %s", uop.describe()));
      uop.result_seen = 1;
      uop.result_cycle = cycle;
      results++;
      if (!uop.claimed && !result[p].exc && !uop.wrong_path && trace.latency_from >= 0 &&
          uop.index >= trace.latency_from) begin
        hit_latency.push_back(int'(cycle - uop.issue_cycle));
        if (verbose) log.info("core", $sformatf("port %0d result I+%0d: %s", p, cycle - uop.issue_cycle,
                                                uop.describe()));
      end
      if (result[p].exc && uop.claimed) begin
        claimed_faults++;
        if (result[p].cause != EXC_LD_ACCESS)
          log.error("result", $sformatf("claimed load got exception %0d: %s", result[p].cause,
                                        uop.describe()));
      end
      if (result[p].exc) begin
        uop.exception = 1;
        uop.exc_cause = int'(result[p].cause);
        uop.exc_tval = result[p].tval;
        complete(uop, cycle);
        continue;
      end
      uop.value = result[p].data;
      if (!uop.insn.fp && uop.insn.rd != 0)
        learn_log.push_back('{cycle, int'(uop.dec.rob_tag), result[p].data});
      if (uop.claimed) begin
        if (cycle <= uop.d_cycle + 6) early_by_d6++;
        else early_late++;
        if (check_d6_hits && !uop.wrong_path && trace.d6_from >= 0 &&
            uop.index >= trace.d6_from) begin
          d6_checked++;
          if (cycle > uop.d_cycle + 6)
            log.error("result", $sformatf("early stack load returned at D+%0d: %s",
                                          cycle - uop.d_cycle, uop.describe()));
        end
      end
      complete(uop, cycle);
    end

    // A load committed in its result cycle keeps its result, also in a flush
    foreach (result_commits[i])
      if (!result_commits[i].result_seen)
        log.error("result", $sformatf("load committed in its result cycle%s lost its result: %s",
                                      vif.core_lsu_flush.valid ? " with a flush" : "",
                                      result_commits[i].describe()));
  endfunction

  function void sample_store_done(longint cycle);
    wd_st_done_t done = vif.lsu_core_st_done;
    wd_tb_uop    uop;
    bit          judged;
    if (!done.valid) return;
    uop = find_live(int'(done.rob_tag));
    if (uop == null || (!uop.has_address() && uop.dec.op != OP_FENCE)) begin
      string owner = "";
      foreach (rob[i]) if (rob[i].has_sq && rob[i].sq_idx == int'(done.sq_idx))
        owner = {" (SQ entry holds ", rob[i].describe(), ")"};
      log.error("store", $sformatf("completion for tag %0d (SQ %0d, exc %0d) with no live store%s%s",
                                   done.rob_tag, done.sq_idx, done.exc, owner,
                                   squashed_text(int'(done.rob_tag))));
      return;
    end
    if (int'(done.sq_idx) != uop.sq_idx)
      log.error("store", $sformatf("SQ index %0d for %s", done.sq_idx, uop.describe()));
    if (uop.done) log.error("store", $sformatf("second completion for %s", uop.describe()));
    if (!uop.issued && uop.dec.op != OP_FENCE)
      log.error("store", $sformatf("completion before issue for %s", uop.describe()));
    if (uop.dec.op inside {OP_AMO, OP_LR, OP_SC} && !done.exc && !uop.granted)
      log.error("start", $sformatf("completion before the start grant: %s", uop.describe()));
    judged = judge != null && !uop.wrong_path && judge.store_done(uop, done, cycle);
    if (done.exc) begin
      uop.exception = 1;
      uop.exc_cause = int'(done.cause);
      uop.exc_tval = done.tval;
    end else if (uop.dec.op inside {OP_AMO, OP_LR, OP_SC}) begin
      if (!done.has_data) log.error("store", $sformatf("no data for %s", uop.describe()));
      uop.value = done.data;
      if (uop.insn.rd != 0) learn_log.push_back('{cycle, int'(uop.dec.rob_tag), done.data});
      if (!uop.wrong_path && !judged && done.data !== uop.insn.rd_value)
        log.error("store", $sformatf("data %h, expected %h: %s", done.data, uop.insn.rd_value,
                                     uop.describe()));
    end
    complete(uop, cycle);
  endfunction

  function void sample_replay_and_start(longint cycle);
    // A replay in the cycle its load is squashed is ignored
    if (vif.lsu_core_replay.valid) begin
      wd_tb_uop uop = find_live(int'(vif.lsu_core_replay.rob_tag));
      bit       late = 0;
      int       tag = int'(vif.lsu_core_replay.rob_tag);
      foreach (squashed_now[i]) if (squashed_now[i].dec.rob_tag == vif.lsu_core_replay.rob_tag) late = 1;
      if (verbose && uop != null) log.info("core", $sformatf("replay of %s", uop.describe()));
      // The replay flushes from its load, load included, so the load must not
      // have committed: it and younger uops would keep a stale value
      if (uop == null && commit_cycle_by_tag[tag] >= 0)
        log.error("replay", $sformatf("replay of tag %0d, a load that committed in cycle %0d: it and younger uops committed before the replay was taken",
                                      tag, commit_cycle_by_tag[tag]));
      else if (uop != null && uop.is_load() && !uop.granted) begin
        // Only the first showing of a load that no older store can replay
        // dates the report of an invalidation of its line. A load already
        // shown carries an earlier mark.
        if (!uop.replay && !store_may_replay(uop))
          foreach (inval_line[id])
            if (inval_replayed[id] < 0 && inval_accepted[id] < cycle && load_line(uop, inval_line[id]))
              inval_replayed[id] = cycle;
        uop.replay = 1;
      end
      else if (uop != null && uop.granted)
        log.error("replay", $sformatf("replay of a granted uop %s", uop.describe()));
      else if (!late)
        log.error("replay", $sformatf("replay of tag %0d with no live load", vif.lsu_core_replay.rob_tag));
    end
    if (vif.lsu_core_start_req.valid) begin
      bit late = 0;
      foreach (squashed_now[i]) if (squashed_now[i].dec.rob_tag == vif.lsu_core_start_req.rob_tag) late = 1;
      if (verbose) log.info("core", $sformatf("start request for tag %0d", vif.lsu_core_start_req.rob_tag));
      if (!late && (rob.size() == 0 || rob[0].dec.rob_tag != vif.lsu_core_start_req.rob_tag))
        log.error("start", $sformatf("start request for tag %0d, not the oldest", vif.lsu_core_start_req.rob_tag));
      else if (!late && !grant_pending && !rob[0].granted) begin
        grant_pending = 1;
        grant_tag = int'(vif.lsu_core_start_req.rob_tag);
        grant_at = cycle + 1 + longint'($urandom_range(grant_delay_max));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reference model, two cycles behind
  // --------------------------------------------------------------------------

  function void model_step(longint cycle);
    longint t2 = cycle - 2;

    if (recover_log.exists(t2)) tracker.recover(int'(recover_log[t2]));
    if (flush_log.exists(t2))
      tracker.flush(flush_values[t2][0], flush_values[t2][1], flush_values[t2][2],
                    flush_values[t2][3]);

    // Learns presented up to t2-1 are applied by t2
    while (learn_log.size() > 0 && learn_log[0].cycle < t2) begin
      wd_model_learn_t learn = learn_log.pop_front();
      if (verbose)
        log.info("model", $sformatf("learn tag %0d value %h from cycle %0d", learn.tag, learn.value,
                                    learn.cycle));
      tracker.learn(learn.tag, learn.value);
    end

    if (by_cycle.exists(t2 - 2)) begin
      foreach (by_cycle[t2-2][i]) begin
        wd_tb_uop uop = by_cycle[t2-2][i];
        if (uop.squashed && uop.squash_cycle <= t2) begin
          if (uop.is_load()) model_maybe_squashed++;
          continue;
        end
        uop.pred = tracker.t2(uop.dec);
        uop.pred_valid = 1;
        check_prediction(uop);
      end
    end
    recover_log.delete(t2);
    flush_log.delete(t2);
  endfunction

  function void check_prediction(wd_tb_uop uop);
    wd_model_pred_t pred = uop.pred;
    int             sure = pred.res_certain ? 0 : 1;
    string          base = base_name(uop.insn.rs1);

    // Elimination
    if (uop.trackable && elim_at(uop.d_cycle + 2)) begin
      if (pred.elim_certain && !uop.eliminated)
        log.error("model", $sformatf("not eliminated, model has %h: %s", pred.elim_value, uop.describe()));
      if (uop.eliminated && !pred.elim_possible)
        log.error("model", $sformatf("eliminated with %h, model has no value: %s", uop.elim_value,
                                     uop.describe()));
      if (uop.eliminated && pred.elim_possible && uop.elim_value !== pred.elim_value)
        log.error("model", $sformatf("eliminated with %h, model has %h: %s", uop.elim_value,
                                     pred.elim_value, uop.describe()));
    end

    // Resolution
    if (uop.claimed && !pred.res_possible)
      log.error("model", $sformatf("claimed a load the model cannot resolve: %s", uop.describe()));
    if (uop.claimed && pred.res_possible) check_claim_address(uop, pred.vaddr);
    if (!uop.is_load()) return;
    if (pred.res_possible) begin
      int     bytes = 1 << uop.insn.size;
      int     sure_drop = pred.res_certain && !uop.squashed ? 0 : 1;
      // The hold-off is judged at D+4, the current cycle. EARLY_EN clear
      // takes the drop ahead of it. A load squashed in this cycle is not
      // counted, and sure_drop leaves it open.
      bit     held = held_off(cycle) && early_at(cycle);
      bit     crosses = pred.vaddr[63:6] != (pred.vaddr + 64'(bytes - 1)) >> 6;
      if (held) model_holdoff[sure_drop]++;
      else if (crosses && early_at(cycle)) model_cross[sure_drop]++;
    end
    model_ld_all[0]++;
    if (pred.res_certain) model_ld_early[0]++;
    else if (pred.res_possible) model_ld_early[1]++;
    else if (pred.cause == RES_UNKNOWN) model_ld_unknown[0]++;
    else if (pred.cause == RES_PENDING) model_ld_pending[0]++;
    else model_ld_untracked[0]++;
    if (!uop.wrong_path) begin
      correct_loads_by_base[base]++;
      if (pred.res_possible) correct_early_by_base[base]++;
    end
    if (uop.insn.rs1 != 2) return;
    model_sp[0]++;
    if (pred.res_certain) model_sp_early[0]++;
    else if (pred.res_possible) model_sp_early[1]++;
    else if (pred.cause == RES_UNKNOWN) model_sp_unknown[0]++;
    else model_sp_pending[0]++;
  endfunction

endclass
