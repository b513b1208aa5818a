// ============================================================================
// wd_tb_uop.svh  One uop in the core model's ROB
// ============================================================================

class wd_tb_uop;

  int              seq;
  int              index;
  int              wrong_pos;
  bit              wrong_path;
  wd_tb_insn_t     insn;
  wd_dec_uop_t     dec;
  longint          d_cycle;

  bit              has_lq;
  bit              has_sq;
  int              lq_idx;
  int              sq_idx;

  bit              trackable;
  bit              needs_wb;
  bit              eliminated;
  logic [63:0]     elim_value;
  bit              claim_seen;
  bit              claimed;
  wd_tb_uop        claim_stores[$];
  bit              issued;
  longint          issue_cycle;
  bit              result_seen;
  longint          result_cycle;
  bit              exception;
  int              exc_cause;
  logic [63:0]     exc_tval;
  longint          inval_cycle;

  bit              done;
  longint          done_cycle;
  logic [63:0]     value;
  bit              wb_sent;
  longint          exec_cycle;

  bit              squashed;
  longint          squash_cycle;
  bit              committed;

  bit              mispredict;
  bit              resolved;
  bit              ckpt_held;
  bit              replay;
  bit              granted;

  wd_tb_uop        src1;
  wd_tb_uop        src2;
  logic [63:0]     rs1_value;
  logic [63:0]     rs2_value;

  bit              pred_valid;
  wd_model_pred_t  pred;

  // Directed-test controls
  longint          wb_at;
  bit              flush_at_commit;

  function new();
    index = -1;
    d_cycle = -1;
    exec_cycle = -1;
    wb_at = -1;
    inval_cycle = -1;
  endfunction

  function bit is_load();
    return dec.op == OP_LOAD;
  endfunction

  function bit is_sq();
    return dec.op inside {OP_STORE, OP_AMO, OP_LR, OP_SC, OP_FENCE};
  endfunction

  function bit has_address();
    return dec.op inside {OP_STORE, OP_AMO, OP_LR, OP_SC};
  endfunction

  function bit sources_ready();
    return (src1 == null || src1.done) && (src2 == null || src2.done);
  endfunction

  function logic [63:0] base_value();
    return src1 != null ? src1.value : rs1_value;
  endfunction

  function logic [63:0] data_value();
    if (!wrong_path && dec.op == OP_STORE) return rs2_value;
    return src2 != null ? src2.value : rs2_value;
  endfunction

  function string describe();
    string flags = "";
    if (wrong_path) flags = {flags, " wrong-path"};
    if (done) flags = {flags, " done"};
    if (mispredict) flags = {flags, " mispredicted"};
    if (dec.branch && !resolved) flags = {flags, " unresolved"};
    if (squashed) flags = {flags, " squashed"};
    return $sformatf("seq %0d rec %0d tag %0d pc %h %s %s rd x%0d rs1 x%0d imm %0d (D %0d%s)",
                     seq, index, dec.rob_tag, insn.pc, insn.klass, insn.op, insn.rd, insn.rs1,
                     insn.imm, d_cycle, flags);
  endfunction

endclass
