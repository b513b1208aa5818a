// ============================================================================
// wd_eau_pkg.sv  Early address unit internal types
// ============================================================================

package wd_eau_pkg;

  import wd_pkg::*;
  import wd_fed_pkg::*;

  localparam int unsigned SLOT_W = $clog2(DEC_WIDTH);
  localparam int unsigned RANK_W = SLOT_W;
  localparam int unsigned SC_PORT_W = $clog2(NUM_SC_PORTS);

  // Decode facts carried alongside the tracker to D+3
  typedef struct packed {
    logic          valid;
    logic          sq_uop;
    logic          sq_addressed;
    sq_idx_t       sq_idx;
    wd_fed_alloc_t fed_entry;
    fed_ptr_t      fed_tail;
  } wd_eau_dec_t;

  // Claimed load waiting for a port
  typedef struct packed {
    lq_idx_t  lq_idx;
    rob_tag_t rob_tag;
    paddr_t   paddr;
    wd_size_e size;
    logic     stack_side;
  } wd_eiq_entry_t;

  // One memory uop in D+4
  typedef struct packed {
    logic              valid;
    logic              is_load;
    logic              addr_known;
    logic              stack_side;
    lq_idx_t           lq_idx;
    rob_tag_t          rob_tag;
    wd_size_e          size;
    paddr_t            paddr;
    xlen_t             vaddr;
    logic              tlb_hit;
    logic              fault;
    logic              noncache;
    logic              crosses;
    logic              port_valid;
    logic [RANK_W-1:0] eiq_rank;
    logic              group_store;
  } wd_eau_d4_t;

  // Where a stack-cache request came from
  typedef struct packed {
    logic              from_eiq;
    logic [SLOT_W-1:0] slot;
    rob_tag_t          rob_tag;
  } wd_eau_sc_src_t;

  // Age of a ROB tag from the oldest uncommitted one
  function automatic rob_tag_t rob_age(rob_tag_t tag, rob_tag_t oldest);
    return tag - oldest;
  endfunction

endpackage
