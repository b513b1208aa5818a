// ============================================================================
// wd_mhu_pkg.sv  Miss-handling unit local types and sizes
// ============================================================================

package wd_mhu_pkg;

  import wd_pkg::*;

  // Each MHU module uses part of the package
  /* verilator lint_off UNUSEDPARAM */

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned WB_ENTRIES = 8;
  localparam int unsigned WB_W = 3;
  localparam int unsigned SNOOP_SLOTS = 2;
  localparam int unsigned COH_DEPTH = 4;
  localparam int unsigned COH_PTR_W = 2;

  // Snoop holds, in cycles. LRSC_HOLD covers the LR's completion and commit,
  // up to 16 integer uops, the SC's arrival at the head and its start.
  localparam int unsigned ATOMIC_HOLD = 32;
  localparam int unsigned LRSC_HOLD = 64;
  localparam int unsigned HOLD_COUNT_W = 6;

  // Snoop answers sent ahead of a waiting eviction before snoops are held off
  localparam int unsigned EVICT_AHEAD = 2;
  localparam int unsigned EVICT_AHEAD_W = 2;

  // A load's first waiter is woken at its install and replays within a few
  // cycles, so 16 cycles cover its reissue and 4-cycle hit with room for
  // wake and pipe contention.
  localparam int unsigned LOAD_HOLD = 16;
  localparam int unsigned LOAD_COUNT_W = 4;

  // Cycles a line waits on a free fill port with writeback room before the
  // port holds new snoops off until a fill starts
  localparam int unsigned FILL_WAIT = 16;
  localparam int unsigned FILL_COUNT_W = 4;

  // Commit-buffer writes in flight at one store port
  localparam int unsigned WR_TRACK_DEPTH = 4;
  localparam int unsigned WR_TRACK_W = 2;

  // Miss ports by requester
  localparam int unsigned DC_ST_MISS_PORT = NUM_LD_PIPES;
  localparam int unsigned SC_RD_MISS_PORT = NUM_LD_PIPES + 1;
  localparam int unsigned SC_WR_MISS_PORT = NUM_MISS_PORTS - 1;

  localparam int unsigned HALF_LINE_W = LINE_W / 2;

  // L2 ids: MSHR index, then one id for each non-cacheable source
  localparam logic [L2_ID_W-1:0] ID_NC_LQ = L2_ID_W'(MSHR_ENTRIES);
  localparam logic [L2_ID_W-1:0] ID_NC_SQ = L2_ID_W'(MSHR_ENTRIES + 1);

  typedef logic [WB_W-1:0] wb_idx_t;
  typedef logic [WR_TRACK_W-1:0] wr_track_ptr_t;

  // ==========================================================================
  // MSHR
  // ==========================================================================

  // MS_FILL holds a line in the buffer, from a migration or from a grant
  typedef enum logic [3:0] {
    MS_FREE    = 4'd0,
    MS_LOOKUP  = 4'd1,
    MS_PROBE   = 4'd2,
    MS_REQUEST = 4'd3,
    MS_WAIT    = 4'd4,
    MS_BEAT    = 4'd5,
    MS_FILL    = 4'd6,
    MS_FILLING = 4'd7,
    MS_HOLD    = 4'd8
  } mshr_phase_e;

  // First access that waited on the MSHR, kept until it completes or is
  // squashed. An installed line stays with its MSHR while one is open.
  typedef enum logic [1:0] {
    WAITER_NONE   = 2'd0,
    WAITER_LOAD   = 2'd1,
    WAITER_STORE  = 2'd2,
    WAITER_ATOMIC = 2'd3
  } waiter_e;

  // Lookup of the requesting cache itself, for the S hint of a GetM. A stale
  // answer is one overtaken by a notice that the line left.
  typedef enum logic [1:0] {
    OWN_NONE  = 2'd0,
    OWN_DUE   = 2'd1,
    OWN_SENT  = 2'd2,
    OWN_STALE = 2'd3
  } own_read_e;

  typedef struct packed {
    mshr_phase_e phase;
    line_addr_t  line;
    logic        to_stack;
    logic        want_m;
    logic        from_l2;
    wd_mesi_e    state;
    logic        ack_due;
    logic        wake_due;
    logic        wake_error;
    own_read_e   own_read;
    logic        hint;
    waiter_e     waiter;
    lq_idx_t     waiter_idx;
  } mshr_entry_t;

  // Lowest set bit of an MSHR mask
  function automatic mshr_idx_t first_set(logic [MSHR_ENTRIES-1:0] mask);
    mshr_idx_t found;
    found = '0;
    for (int idx = MSHR_ENTRIES - 1; idx >= 0; idx--) begin
      if (mask[idx]) begin
        found = mshr_idx_t'(idx);
      end
    end
    return found;
  endfunction

  // Snoop hold kinds, in the order one line passes through them
  typedef enum logic [1:0] {
    HOLD_INSTALL = 2'd0,
    HOLD_LOOKUP  = 2'd1,
    HOLD_RESERVE = 2'd2
  } hold_kind_e;

  // Lookup of the other cache for a new miss
  typedef struct packed {
    logic       valid;
    mshr_idx_t  mshr;
    line_addr_t line;
    logic       own;
  } mshr_lookup_t;

  typedef struct packed {
    logic       valid;
    mshr_idx_t  mshr;
    logic       hit;
    wd_mesi_e   state;
    line_data_t data;
  } lookup_rsp_t;

  typedef struct packed {
    logic       valid;
    mshr_idx_t  mshr;
    line_addr_t line;
    logic       want_m;
    logic       hint;
  } l2_get_t;

  // Snoop probe of the MSHR buffers and the writeback buffer
  typedef struct packed {
    logic          valid;
    line_addr_t    line;
    wd_l2_snp_op_e op;
  } snoop_probe_t;

  typedef struct packed {
    logic       hit;
    logic       dirty;
    line_data_t data;
  } probe_rsp_t;

  typedef struct packed {
    logic      valid;
    mshr_idx_t mshr;
  } mshr_ack_t;

  // ==========================================================================
  // Writeback buffer
  // ==========================================================================

  typedef enum logic [2:0] {
    WB_FREE     = 3'd0,
    WB_RESERVED = 3'd1,
    WB_PENDING  = 3'd2,
    WB_SENDING  = 3'd3,
    WB_WAIT_ACK = 3'd4
  } wb_phase_e;

  typedef struct packed {
    wb_phase_e  phase;
    line_addr_t line;
    logic       dirty;
    logic       behind;
  } wb_entry_t;

  // ==========================================================================
  // Snoop pipeline
  // ==========================================================================

  // Owner of a coherence request in flight at one cache
  typedef struct packed {
    logic      snoop;
    mshr_idx_t mshr;
  } coh_owner_t;

  typedef enum logic [1:0] {
    SN_FREE   = 2'd0,
    SN_LOOKUP = 2'd1,
    SN_ANSWER = 2'd2
  } snoop_stage_e;

  typedef struct packed {
    snoop_stage_e  stage;
    line_addr_t    line;
    wd_l2_snp_op_e op;
    logic          dc_done;
    logic          sc_done;
    logic          hit;
    logic          dirty;
  } snoop_slot_t;

  typedef struct packed {
    logic       valid;
    line_addr_t line;
    logic       has_data;
  } answer_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
