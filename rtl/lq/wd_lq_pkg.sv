// ============================================================================
// wd_lq_pkg.sv  Load-queue entry and pipe types
// ============================================================================

package wd_lq_pkg;

  import wd_pkg::*;

  // ==========================================================================
  // Entry state
  // ==========================================================================

  typedef enum logic [2:0] {
    ST_ISSUE = 3'd0,
    ST_EARLY = 3'd1,
    ST_PIPE  = 3'd2,
    ST_WAIT  = 3'd3,
    ST_READY = 3'd4,
    ST_NC    = 3'd5,
    ST_DONE  = 3'd6
  } wd_lq_state_e;

  typedef enum logic [1:0] {
    WAIT_MSHR      = 2'd0,
    WAIT_MSHR_FREE = 2'd1,
    WAIT_DTLB      = 2'd2,
    WAIT_DATA      = 2'd3
  } wd_lq_wait_e;

  // Written at allocation
  typedef struct packed {
    rob_tag_t rob_tag;
    gpr_t     rd;
    logic     fp;
    wd_size_e size;
    logic     mem_unsigned;
    logic     steer_sc;
    sq_ptr_t  sq_tail;
  } wd_lq_static_t;

  // Reset control bits
  typedef struct packed {
    logic         valid;
    wd_lq_state_e state;
    wd_lq_wait_e  cause;
    logic         claimed;
    logic         xlated;
    logic         part;
    logic         line_b_valid;
    logic         perf;
    logic         finish;
    logic         exc;
  } wd_lq_ctrl_t;

  // Addresses and data, not reset
  typedef struct packed {
    xlen_t      vaddr;
    paddr_t     paddr;
    line_addr_t line_b;
    xlen_t      data;
    mshr_idx_t  mshr;
    sq_idx_t    sq_idx;
    wd_exc_e    cause;
  } wd_lq_data_t;

  // ==========================================================================
  // Pipe stages
  // ==========================================================================

  typedef struct packed {
    logic         valid;
    lq_idx_t      lq_idx;
    logic         early;
    logic         xlated;
    logic         finish;
    logic         steer_sc;
    logic         part;
    logic         split;
    wd_size_e     size;
    xlen_t        vaddr;
    paddr_t       paddr;
    logic access;
    logic         tlb_miss;
    logic         noncache;
    logic         exc;
    wd_exc_e      cause;
    logic         dtlb_woken;
    logic         free_seen;
  } wd_lq_stage_t;

  // Outcome of E4
  typedef enum logic [2:0] {
    OUT_DONE  = 3'd0,
    OUT_EXC   = 3'd1,
    OUT_PART  = 3'd2,
    OUT_WAIT  = 3'd3,
    OUT_READY = 3'd4,
    OUT_NC    = 3'd5
  } wd_lq_out_e;

  typedef struct packed {
    logic        valid;
    lq_idx_t     lq_idx;
    wd_lq_out_e  kind;
    wd_lq_wait_e cause;
    mshr_idx_t   mshr;
    sq_idx_t     sq_idx;
    logic        xlated;
    logic        part;
    xlen_t       vaddr;
    paddr_t      paddr;
    xlen_t       data;
    logic        replay;
  } wd_lq_update_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [3:0] size_bytes(wd_size_e size);
    return 4'd1 << size;
  endfunction

  // Extend the low bytes of a loaded value to XLEN
  function automatic xlen_t extend_load(xlen_t raw, wd_size_e size, logic mem_unsigned, logic fp);
    xlen_t value;
    unique case (size)
      SIZE_B:  value = {{56{~mem_unsigned & raw[7]}}, raw[7:0]};
      SIZE_H:  value = {{48{~mem_unsigned & raw[15]}}, raw[15:0]};
      SIZE_W:  value = {{32{~mem_unsigned & raw[31]}}, raw[31:0]};
      default: value = raw;
    endcase
    // Single-precision values are NaN-boxed in the FP register file
    if (fp && size == SIZE_W) begin
      value[63:32] = '1;
    end
    return value;
  endfunction

  // Byte mask of count bytes starting at first, over a 16-byte window
  function automatic logic [15:0] byte_span(logic [3:0] first, logic [3:0] count);
    logic [15:0] ones;
    ones = (16'd1 << count) - 16'd1;
    return ones << first;
  endfunction

  // Store pointer older than a recorded store-queue tail
  function automatic logic sq_older(sq_ptr_t store, sq_ptr_t tail);
    if (store[SQ_IDX_W] == tail[SQ_IDX_W]) begin
      return store[SQ_IDX_W-1:0] < tail[SQ_IDX_W-1:0];
    end
    return store[SQ_IDX_W-1:0] >= tail[SQ_IDX_W-1:0];
  endfunction

endpackage
