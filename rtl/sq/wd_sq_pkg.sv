// ============================================================================
// wd_sq_pkg.sv  Store-queue and commit-buffer local types
// ============================================================================

package wd_sq_pkg;

  import wd_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // Each module of the unit uses a subset
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned CB_IDX_W = 3;
  localparam int unsigned CB_DWORDS = LINE_BYTES / 8;
  localparam int unsigned CB_FIFO_DEPTH = 8;
  localparam int unsigned CB_FIFO_W = 3;
  localparam int unsigned WINDOW_BYTES = 16;

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [CB_IDX_W-1:0] cb_idx_t;
  typedef logic [SQ_IDX_W:0] sq_count_t;
  typedef logic [2:0] dw_idx_t;

  // ==========================================================================
  // Entry kinds and state
  // ==========================================================================

  typedef enum logic [2:0] {
    SQ_STORE = 3'd0,
    SQ_AMO   = 3'd1,
    SQ_LR    = 3'd2,
    SQ_SC    = 3'd3,
    SQ_FENCE = 3'd4
  } wd_sq_kind_e;

  // Per-entry control, reset
  typedef struct packed {
    wd_sq_kind_e kind;
    wd_size_e    size;
    wd_amo_e     amo_op;
    gpr_t        rd;
    rob_tag_t    rob_tag;
    logic        to_stack;
    logic        split;
    logic [1:0]  pa_valid;
    logic        tlb_wait;
    logic        retry;
    logic        done;
    logic        fault;
    logic        nc;
    logic        data_ready;
    logic        performed;
  } wd_sq_entry_t;

  // Physical placement of the two parts; part 1 always starts at offset 0
  typedef struct packed {
    line_addr_t  line0;
    dw_idx_t     dw0;
    logic [15:0] mask0;
    line_addr_t  line1;
    logic [7:0]  mask1;
  } wd_sq_pa_t;

  // ==========================================================================
  // Store pipe
  // ==========================================================================

  typedef struct packed {
    logic        valid;
    sq_idx_t     idx;
    logic        part;
    logic        then_part1;
    wd_sq_kind_e kind;
    logic        misaligned;
    xlen_t       vaddr;
    logic [3:0]  bytes;
    logic        wake_seen;
  } wd_sq_stage_t;

  // E1 write of address and rotated data
  typedef struct packed {
    logic    valid;
    sq_idx_t idx;
    xlen_t   vaddr;
    xlen_t   data;
    logic    split;
  } wd_sq_issue_wr_t;

  // E3 outcome of one part
  typedef struct packed {
    logic       valid;
    sq_idx_t    idx;
    logic       part;
    logic       miss;
    logic       retry;
    logic       fault;
    wd_exc_e    cause;
    xlen_t      vaddr;
    paddr_t     paddr;
    logic       nc;
    logic [3:0] bytes;
  } wd_sq_pipe_res_t;

  // E3 outcome against its entry, as the completion port sees it
  typedef struct packed {
    logic        ok;
    logic        kill;
    logic        done;
    logic        first_data;
    wd_sq_kind_e kind;
    rob_tag_t    rob_tag;
  } wd_sq_outcome_t;

  // Store-pipe completion held back behind its resolve pulse
  typedef struct packed {
    logic     valid;
    sq_idx_t  idx;
    rob_tag_t rob_tag;
    logic     fault;
    wd_exc_e  cause;
    xlen_t    tval;
  } wd_sq_cmpl_t;

  // Completion from the oldest-uop sequencer
  typedef struct packed {
    logic     valid;
    sq_idx_t  idx;
    rob_tag_t rob_tag;
    gpr_t     rd;
    logic     has_data;
    xlen_t    data;
    logic     exc;
    wd_exc_e  cause;
    xlen_t    tval;
  } wd_sq_done_t;

  // ==========================================================================
  // Commit buffer
  // ==========================================================================

  // One store part leaving the store-queue head
  typedef struct packed {
    logic        valid;
    line_addr_t  line;
    dw_idx_t     dw;
    logic [15:0] mask;
    xlen_t       data;
    logic        to_stack;
  } wd_cb_merge_t;

  // Store-queue head part on its way into the buffer
  typedef struct packed {
    logic         valid;
    sq_idx_t      idx;
    logic         last;
    wd_cb_merge_t merge;
  } wd_sq_move_t;

  typedef struct packed {
    logic [WINDOW_BYTES-1:0] byte_valid;
    logic [2*XLEN-1:0]       data;
  } wd_cb_fwd_t;

  // Line entry control
  typedef struct packed {
    logic                  valid;
    logic                  dropped;
    logic                  report;
    logic                  wait_wake;
    logic                  wait_free;
    mshr_idx_t             mshr;
    logic                  to_stack;
    logic [CB_DWORDS-1:0]  pend;
    logic [CB_DWORDS-1:0]  flight;
    line_addr_t            line;
    logic [LINE_BYTES-1:0] mask;
  } wd_cb_entry_t;

  // Drain write on its way to a cache
  typedef struct packed {
    logic       valid;
    cb_idx_t    entry;
    dw_idx_t    dw;
    logic       to_stack;
    paddr_t     paddr;
    logic [7:0] byte_en;
    xlen_t      data;
  } wd_cb_out_t;

  // Drain write waiting for its response
  typedef struct packed {
    cb_idx_t entry;
    dw_idx_t dw;
  } wd_cb_flight_t;

  // ==========================================================================
  // Pointer arithmetic
  // ==========================================================================

  // Pointers count 0..2*entries-1 as wrap*entries + index. The entry count
  // is an argument so that a reduced-size store queue keeps the index width.
  function automatic logic [SQ_IDX_W:0] sq_ptr_pos(sq_ptr_t ptr, sq_count_t entries);
    return ptr[SQ_IDX_W] ? {1'b0, ptr[SQ_IDX_W-1:0]} + entries : {1'b0, ptr[SQ_IDX_W-1:0]};
  endfunction

  // Distance from b forward to a, modulo the pointer span
  function automatic logic [SQ_IDX_W:0] sq_ptr_diff(sq_ptr_t a, sq_ptr_t b, sq_count_t entries);
    logic [SQ_IDX_W+1:0] pos_a;
    logic [SQ_IDX_W+1:0] pos_b;
    logic [SQ_IDX_W+1:0] diff;
    pos_a = {1'b0, sq_ptr_pos(a, entries)};
    pos_b = {1'b0, sq_ptr_pos(b, entries)};
    diff  = pos_a - pos_b;
    if (pos_a < pos_b) begin
      diff = diff + {entries, 1'b0};
    end
    return diff[SQ_IDX_W:0];
  endfunction

  function automatic sq_ptr_t sq_ptr_add(sq_ptr_t ptr, logic [SQ_IDX_W:0] count,
                                         sq_count_t entries);
    logic [SQ_IDX_W:0] sum;
    logic              wrap;
    sum  = {1'b0, ptr[SQ_IDX_W-1:0]} + count;
    wrap = ptr[SQ_IDX_W];
    if (sum >= entries) begin
      sum  = sum - entries;
      wrap = ~wrap;
    end
    return {wrap, sum[SQ_IDX_W-1:0]};
  endfunction

  // Position of an index counted from the head index
  function automatic logic [SQ_IDX_W-1:0] sq_idx_offset(sq_idx_t idx, sq_idx_t head,
                                                        sq_count_t entries);
    logic [SQ_IDX_W:0] diff;
    diff = {1'b0, idx} - {1'b0, head};
    if (idx < head) begin
      diff = diff + entries;
    end
    return diff[SQ_IDX_W-1:0];
  endfunction

  // Index lies in [first, last) of the window that starts at first. Each bound
  // is compared against the index alone, so a constant index reduces to a
  // thermometer decode.
  function automatic logic sq_idx_in_range(sq_idx_t idx, sq_ptr_t first, sq_ptr_t last);
    logic at_or_after_first;
    logic idx_wrap;
    at_or_after_first = idx >= first[SQ_IDX_W-1:0];
    idx_wrap = at_or_after_first ? first[SQ_IDX_W] : ~first[SQ_IDX_W];
    if (idx_wrap == last[SQ_IDX_W]) begin
      return idx < last[SQ_IDX_W-1:0];
    end
    return at_or_after_first;
  endfunction

  function automatic sq_idx_t sq_idx_next(sq_idx_t idx, sq_count_t entries);
    return ({1'b0, idx} == entries - 1'b1) ? '0 : idx + 1'b1;
  endfunction

  // ==========================================================================
  // Byte helpers
  // ==========================================================================

  function automatic logic [3:0] size_bytes(wd_size_e size);
    case (size)
      SIZE_B:  return 4'd1;
      SIZE_H:  return 4'd2;
      SIZE_W:  return 4'd4;
      default: return 4'd8;
    endcase
  endfunction

  // Byte j of the result holds the byte that lands on address bits 2:0 == j
  // The source lane is held in three bits, so that it wraps. Computed inside
  // the byte index, it would widen to 32 bits and fall out of range.
  function automatic xlen_t rotate_to_lane(xlen_t value, logic [2:0] offset);
    xlen_t      result;
    logic [2:0] source;
    for (int lane = 0; lane < 8; lane++) begin
      source            = 3'(lane) - offset;
      result[8*lane+:8] = value[8*source+:8];
    end
    return result;
  endfunction

  function automatic xlen_t rotate_from_lane(xlen_t value, logic [2:0] offset);
    xlen_t      result;
    logic [2:0] source;
    for (int lane = 0; lane < 8; lane++) begin
      source            = 3'(lane) + offset;
      result[8*lane+:8] = value[8*source+:8];
    end
    return result;
  endfunction

  // Mask of count bytes from offset within a doubleword pair
  function automatic logic [15:0] pair_mask(logic [2:0] offset, logic [3:0] count);
    logic [15:0] ones;
    ones = 16'((17'd1 << count) - 17'd1);
    return ones << offset;
  endfunction

  // ==========================================================================
  // Priority trees
  // ==========================================================================

  // Index of the highest set bit, as a six-level tree
  function automatic logic [6:0] highest_set64(logic [63:0] vec);
    logic [31:0]      found1;
    logic [31:0][0:0] index1;
    logic [15:0]      found2;
    logic [15:0][1:0] index2;
    logic [ 7:0]      found3;
    logic [ 7:0][2:0] index3;
    logic [ 3:0]      found4;
    logic [ 3:0][3:0] index4;
    logic [ 1:0]      found5;
    logic [ 1:0][4:0] index5;
    logic             found6;
    logic [ 5:0]      index6;
    for (int node = 0; node < 32; node++) begin
      found1[node] = vec[2*node+1] | vec[2*node];
      index1[node] = vec[2*node+1];
    end
    for (int node = 0; node < 16; node++) begin
      found2[node] = found1[2*node+1] | found1[2*node];
      index2[node] = found1[2*node+1] ? {1'b1, index1[2*node+1]} : {1'b0, index1[2*node]};
    end
    for (int node = 0; node < 8; node++) begin
      found3[node] = found2[2*node+1] | found2[2*node];
      index3[node] = found2[2*node+1] ? {1'b1, index2[2*node+1]} : {1'b0, index2[2*node]};
    end
    for (int node = 0; node < 4; node++) begin
      found4[node] = found3[2*node+1] | found3[2*node];
      index4[node] = found3[2*node+1] ? {1'b1, index3[2*node+1]} : {1'b0, index3[2*node]};
    end
    for (int node = 0; node < 2; node++) begin
      found5[node] = found4[2*node+1] | found4[2*node];
      index5[node] = found4[2*node+1] ? {1'b1, index4[2*node+1]} : {1'b0, index4[2*node]};
    end
    found6 = found5[1] | found5[0];
    index6 = found5[1] ? {1'b1, index5[1]} : {1'b0, index5[0]};
    return {found6, index6};
  endfunction

  // Index of the lowest set bit
  function automatic logic [6:0] lowest_set64(logic [63:0] vec);
    logic [63:0] reversed;
    logic [ 6:0] high;
    for (int bit_pos = 0; bit_pos < 64; bit_pos++) begin
      reversed[bit_pos] = vec[63-bit_pos];
    end
    high = highest_set64(reversed);
    return {high[6], 6'd63 - high[5:0]};
  endfunction

endpackage
