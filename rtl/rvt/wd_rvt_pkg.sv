// ============================================================================
// wd_rvt_pkg.sv  Tracker and checkpoint local types
// ============================================================================

package wd_rvt_pkg;

  import wd_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned VER_W = ROB_TAG_W;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned VER_INC_W = 3;

  typedef logic [VER_W-1:0] ver_t;
  typedef logic [PREFIX_W-1:0] prefix_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // ==========================================================================
  // Uop classes and chain roots
  // ==========================================================================

  typedef enum logic [2:0] {
    KIND_NONE   = 3'd0,
    KIND_LINK   = 3'd1,
    KIND_CONST  = 3'd2,
    KIND_LOAD   = 3'd3,
    KIND_STORE  = 3'd4,
    KIND_ATOMIC = 3'd5,
    KIND_OTHER  = 3'd6
  } wd_rvt_kind_e;

  typedef enum logic [1:0] {
    ROOT_REG   = 2'd0,
    ROOT_CONST = 2'd1,
    ROOT_OWN   = 2'd2
  } wd_rvt_root_e;

  // ==========================================================================
  // Structs
  // ==========================================================================

  // Register state. The value is raw + delta, so a learn never needs an add.
  typedef struct packed {
    wd_rstate_e state;
    rob_tag_t   tag;
    xlen_t      raw;
    xlen_t      delta;
  } wd_rvt_entry_t;

  // Decoded uop as the tracker sees it
  typedef struct packed {
    logic             valid;
    wd_rvt_kind_e     kind;
    logic             writes;
    gpr_t             rd;
    gpr_t             src;
    prefix_t          link_imm;
    logic [IMM_W-1:0] imm;
    logic             auipc;
    xlen_t            pc;
    rob_tag_t         rob_tag;
    logic             branch;
    ckpt_id_t         ckpt_id;
    logic             is_load;
    logic             is_store;
    wd_size_e         size;
    logic             mem_unsigned;
    logic             fp;
    lq_idx_t          lq_idx;
    sq_idx_t          sq_idx;
    wd_tails_t        tails;
  } wd_rvt_uop_t;

  // Chain description of one slot, formed in T1
  typedef struct packed {
    wd_rvt_root_e         root;
    slot_t                head;
    logic                 untracked;
    rob_tag_t             fallback_tag;
    logic                 const_auipc;
    xlen_t                const_pc;
    logic [IMM_W-1:0]     const_imm;
    prefix_t              sum_full;
    prefix_t              sum_tail;
    logic [VER_INC_W-1:0] ver_inc;
  } wd_rvt_chain_t;

  // Read value of a register without storage
  localparam wd_rvt_entry_t UNTRACKED_ENTRY = '{state: RS_UNKNOWN, tag: '0, raw: '0, delta: '0};

  // Registered learn port
  typedef struct packed {
    logic     valid;
    rob_tag_t rob_tag;
    xlen_t    value;
  } wd_rvt_learn_t;

  // One checkpoint row
  typedef struct packed {
    ver_t [NUM_GPRS-1:0]           ver;
    wd_rvt_entry_t [NUM_BASES-1:0] base;
    wd_tails_t                     tails;
  } wd_ckpt_row_t;

  // ==========================================================================
  // Functions
  // ==========================================================================

  function automatic logic is_tracked(gpr_t reg_idx, logic track_all);
    return (reg_idx != '0) && (track_all || (reg_idx == REG_SP) || (reg_idx == REG_S0));
  endfunction

  function automatic gpr_t base_reg(int unsigned base_idx);
    case (base_idx)
      0:       return REG_SP;
      1:       return REG_GP;
      2:       return REG_TP;
      default: return REG_S0;
    endcase
  endfunction

  // Age order relative to the oldest uncommitted uop
  function automatic logic is_younger(rob_tag_t tag, rob_tag_t ref_tag, rob_tag_t oldest);
    rob_tag_t tag_age;
    rob_tag_t ref_age;
    tag_age = tag - oldest;
    ref_age = ref_tag - oldest;
    return tag_age > ref_age;
  endfunction

  // A PENDING entry whose producer is on a learn port becomes KNOWN. At most
  // one port carries a given tag in a cycle, so the value is an AND-OR select
  // rather than a priority chain over the ports. A reduced build reads only
  // its first ports.
  function automatic wd_rvt_entry_t apply_learn(
      wd_rvt_entry_t entry, wd_rvt_learn_t [NUM_LEARN-1:0] learn, int unsigned ports);
    wd_rvt_entry_t result;
    logic          hit;
    xlen_t         value;
    result = entry;
    hit    = 1'b0;
    value  = '0;
    for (int port = 0; port < ports; port++) begin
      if (learn[port].valid && (learn[port].rob_tag == entry.tag)) begin
        hit   = 1'b1;
        value = value | learn[port].value;
      end
    end
    if (hit && (entry.state == RS_PENDING)) begin
      result.state = RS_KNOWN;
      result.raw   = value;
    end
    return result;
  endfunction

  // The upper immediate bits only repeat bit 11
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic prefix_t sext_imm12(logic [IMM_W-1:0] imm);
    /* verilator lint_on UNUSEDSIGNAL */
    return {{(PREFIX_W - 12) {imm[11]}}, imm[11:0]};
  endfunction

  // Carry-save sum of four masked immediates, one carry-propagate add
  function automatic prefix_t csa_sum4(prefix_t [DEC_WIDTH-1:0] term, logic [DEC_WIDTH-1:0] mask);
    prefix_t [DEC_WIDTH-1:0] op;
    prefix_t sum_a;
    prefix_t carry_a;
    prefix_t sum_b;
    prefix_t carry_b;
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      op[slot] = mask[slot] ? term[slot] : '0;
    end
    sum_a   = op[0] ^ op[1] ^ op[2];
    carry_a = ((op[0] & op[1]) | (op[0] & op[2]) | (op[1] & op[2])) << 1;
    sum_b   = sum_a ^ carry_a ^ op[3];
    carry_b = ((sum_a & carry_a) | (sum_a & op[3]) | (carry_a & op[3])) << 1;
    return sum_b + carry_b;
  endfunction

endpackage
