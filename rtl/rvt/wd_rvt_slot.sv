// ============================================================================
// wd_rvt_slot.sv  T2 root select and 64-bit add of one slot
// ============================================================================

module wd_rvt_slot
  import wd_pkg::*;
  import wd_rvt_pkg::*;
#(
    parameter int unsigned SLOT        = 0,
    parameter int unsigned LEARN_PORTS = NUM_LEARN
) (
    // Each slot takes the whole uop and chain and reads the fields it needs
    /* verilator lint_off UNUSEDSIGNAL */
    input  wd_rvt_uop_t                   t2_uop,
    input  wd_rvt_chain_t                 t2_chain,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wd_rvt_entry_t [DEC_WIDTH-1:0] t2_port,
    input  wd_rvt_learn_t [NUM_LEARN-1:0] t2_learn,
    output wd_rvt_entry_t                 t2_result,
    output logic                          t2_elim_ok,
    output logic                          t2_addr_known,
    output wd_res_e                       t2_res_cause,
    output xlen_t                         t2_sum
);

  // ==========================================================================
  // Root select
  // ==========================================================================

  wd_rvt_entry_t head_entry;
  // The delta is read from the head entry, ahead of the learns
  /* verilator lint_off UNUSEDSIGNAL */
  wd_rvt_entry_t root_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          root_unknown;
  logic          head_is_self;

  // The learns of this cycle are matched after the head select, so that
  // only one tag compare per learn port lies ahead of the add. A learn turns
  // a PENDING root KNOWN and leaves its delta and an UNKNOWN root alone.
  assign head_entry   = t2_port[t2_chain.head];
  assign root_entry   = apply_learn(head_entry, t2_learn, LEARN_PORTS);
  assign head_is_self = (t2_chain.head == slot_t'(SLOT));
  assign root_unknown = t2_chain.untracked || (head_entry.state == RS_UNKNOWN);

  xlen_t      op_a;
  xlen_t      op_b;
  prefix_t    op_c;
  wd_rstate_e sum_state;
  rob_tag_t   sum_tag;

  // Operands known before the learns
  always_comb begin
    op_b = '0;
    op_c = t2_chain.sum_full;
    case (t2_chain.root)
      ROOT_REG: begin
        if (root_unknown) begin
          // The head then executes, so the chain waits on its tag
          op_c = t2_chain.sum_tail;
        end else begin
          op_b = head_entry.delta;
        end
      end
      ROOT_CONST: begin
        op_b = {{(XLEN - IMM_W) {t2_chain.const_imm[IMM_W-1]}}, t2_chain.const_imm};
      end
      default: begin
      end
    endcase
  end

  // Root value and state after the learns
  always_comb begin
    op_a      = '0;
    sum_state = RS_PENDING;
    sum_tag   = t2_chain.fallback_tag;
    case (t2_chain.root)
      ROOT_REG: begin
        if (!root_unknown && (root_entry.state == RS_KNOWN)) begin
          op_a      = root_entry.raw;
          sum_state = RS_KNOWN;
        end else if (!root_unknown) begin
          sum_tag = root_entry.tag;
        end
      end
      ROOT_CONST: begin
        op_a      = t2_chain.const_auipc ? t2_chain.const_pc : '0;
        sum_state = RS_KNOWN;
      end
      default: begin
      end
    endcase
  end

  xlen_t offset;
  xlen_t sum;

  // The learned value settles last, so the other two operands are added first
  assign offset = op_b + {{(XLEN - PREFIX_W) {op_c[PREFIX_W-1]}}, op_c};
  assign sum    = op_a + offset;
  assign t2_sum = sum;

  // ==========================================================================
  // Result for rd
  // ==========================================================================

  logic own_result;

  assign own_result = (t2_uop.kind == KIND_LOAD) || (t2_uop.kind == KIND_ATOMIC) ||
                      (t2_uop.kind == KIND_OTHER);

  always_comb begin
    t2_result.state = sum_state;
    t2_result.tag   = sum_tag;
    t2_result.raw   = sum;
    t2_result.delta = '0;
    if (own_result) begin
      t2_result.state = RS_PENDING;
      t2_result.tag   = t2_uop.rob_tag;
      t2_result.delta = '0;
    end else if (sum_state == RS_PENDING) begin
      t2_result.delta = sum;
    end
  end

  assign t2_elim_ok = t2_uop.valid && t2_uop.writes && (sum_state == RS_KNOWN) &&
                      ((t2_uop.kind == KIND_LINK) || (t2_uop.kind == KIND_CONST));

  // ==========================================================================
  // Address and resolution cause
  // ==========================================================================

  logic mem_addr;
  logic atomic_addr;

  // AMOs and SCs get an address for the disambiguator but no resolution
  // cause, which counts loads and stores only. An LR writes no byte.
  assign mem_addr      = (t2_uop.kind == KIND_LOAD) || (t2_uop.kind == KIND_STORE);
  assign atomic_addr   = (t2_uop.kind == KIND_ATOMIC) && t2_uop.is_store;
  assign t2_addr_known = (mem_addr || atomic_addr) && (sum_state == RS_KNOWN);

  always_comb begin
    t2_res_cause = RES_PENDING;
    if (!mem_addr) begin
      t2_res_cause = RES_INELIGIBLE;
    end else if (sum_state == RS_KNOWN) begin
      t2_res_cause = RES_EARLY;
    end else if ((t2_chain.root == ROOT_REG) && head_is_self && t2_chain.untracked) begin
      t2_res_cause = RES_UNTRACKED;
    end else if ((t2_chain.root == ROOT_REG) && head_is_self && root_unknown) begin
      t2_res_cause = RES_UNKNOWN;
    end
  end

endmodule
