// ============================================================================
// wd_fed.sv  Front-end store disambiguator
// ============================================================================

module wd_fed
  import wd_pkg::*;
  import wd_fed_pkg::*;
#(
    parameter int unsigned ENTRIES = FED_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Decode allocation
    input  logic                          eau_fed_alloc_en_d,
    input  logic          [DEC_WIDTH-1:0] eau_fed_sq_uop_d,
    input  logic          [DEC_WIDTH-1:0] eau_fed_ranged_d,
    input  wd_size_e      [DEC_WIDTH-1:0] eau_fed_size_d,
    input  sq_idx_t       [DEC_WIDTH-1:0] eau_fed_sq_idx_d,
    output wd_fed_alloc_t [DEC_WIDTH-1:0] fed_eau_alloc_d,
    output fed_ptr_t      [DEC_WIDTH-1:0] fed_eau_tail_d,

    // Store resolution
    input wd_fed_resolve_t [DEC_WIDTH-1:0] eau_fed_resolve_d3,
    // The index alone names a store in flight, so the wrap bit is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input wd_st_resolve_t                  sq_fed_resolve,
    /* verilator lint_on UNUSEDSIGNAL */

    // Release, occupancy and kill
    input logic     [       1:0] sq_fed_to_cb,
    input logic     [SQ_IDX_W:0] sq_fed_inflight,
    input logic     [       2:0] eau_fed_st_commit,
    input logic                  eau_fed_recover,
    input logic                  eau_fed_flush,
    input fed_ptr_t              eau_fed_restore_tail,

    // Load check
    input  logic          [DEC_WIDTH-1:0] eau_fed_ld_valid_d3,
    input  fed_ptr_t      [DEC_WIDTH-1:0] eau_fed_ld_tail_d3,
    input  wd_fed_range_t [DEC_WIDTH-1:0] eau_fed_ld_range_d4,
    output logic          [DEC_WIDTH-1:0] fed_eau_unresolved_d4,
    output logic          [DEC_WIDTH-1:0] fed_eau_overlap_d4,
    output logic                          fed_eau_overflow_d4
);

  localparam int unsigned SLOT_SEL_W = $clog2(DEC_WIDTH);

  // Pointers keep the port width and wrap at twice FED_ENTRIES. A smaller
  // power-of-two size divides that range, so the low bits of a pointer are
  // still its entry and the next bit its lap.
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  if (ENTRIES < DEC_WIDTH || ENTRIES > FED_ENTRIES || (ENTRIES & (ENTRIES - 1)) != 0)
  begin : g_size_check
    $error("wd_fed: ENTRIES must be a power of two from %0d to %0d", DEC_WIDTH, FED_ENTRIES);
  end

  typedef logic [ENTRY_W-1:0] fed_idx_t;
  typedef logic [ENTRIES-1:0] fed_mask_t;

  // The lap bits above the entry are not read here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic fed_idx_t entry_of(fed_ptr_t ptr);
    /* verilator lint_on UNUSEDSIGNAL */
    return ptr[ENTRY_W-1:0];
  endfunction

  // Entries [head, tail) of the ring
  function automatic fed_mask_t ring_mask(fed_ptr_t head, fed_ptr_t tail);
    fed_mask_t from_head;
    fed_mask_t below_tail;
    from_head  = {ENTRIES{1'b1}} << entry_of(head);
    below_tail = ~({ENTRIES{1'b1}} << entry_of(tail));
    if (head[ENTRY_W] == tail[ENTRY_W]) begin
      return from_head & below_tail;
    end
    return from_head | below_tail;
  endfunction

  function automatic sq_idx_t sq_idx_inc(sq_idx_t idx);
    return (idx == sq_idx_t'(SQ_ENTRIES - 1)) ? '0 : idx + sq_idx_t'(1);
  endfunction

  function automatic sq_idx_t sq_idx_add(sq_idx_t idx, logic [2:0] count);
    logic [SQ_IDX_W:0] sum;
    sum = (SQ_IDX_W + 1)'(idx) + (SQ_IDX_W + 1)'(count);
    return (sum >= (SQ_IDX_W + 1)'(SQ_ENTRIES)) ? sq_idx_t'(sum - (SQ_IDX_W + 1)'(SQ_ENTRIES)) :
                                                  sq_idx_t'(sum);
  endfunction

  // Places from base to idx in store-queue order
  function automatic sq_idx_t sq_idx_offset(sq_idx_t idx, sq_idx_t base);
    return (idx >= base) ? idx - base : idx + sq_idx_t'(SQ_ENTRIES) - base;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  fed_ptr_t                                     head_q;
  fed_ptr_t                                     tail_q;
  fed_ptr_t                                     cmt_q;
  sq_idx_t                                      sq_head_q;
  sq_idx_t                                      sq_cmt_q;
  fed_mask_t                                    valid_q;
  fed_mask_t                                    resolved_q;
  fed_mask_t                                    low_valid_q;
  fed_mask_t                                    high_valid_q;
  logic         [  ENTRIES-1:0][BYTE_CNT_W-1:0] need_q;
  logic         [  ENTRIES-1:0][BYTE_CNT_W-1:0] got_q;
  sq_idx_t      [  ENTRIES-1:0]                 sq_idx_q;
  wd_fed_span_t [  ENTRIES-1:0]                 low_q;
  wd_fed_span_t [  ENTRIES-1:0]                 high_q;
  fed_mask_t    [DEC_WIDTH-1:0]                 older_q;

  fed_ptr_t                                     occupancy;

  assign occupancy = tail_q - head_q;

  // ==========================================================================
  // Allocation at decode
  // ==========================================================================

  fed_ptr_t  free_count;
  fed_mask_t alloc_mask;

  assign free_count = fed_ptr_t'(ENTRIES) - occupancy;

  always_comb begin
    fed_ptr_t seen;
    fed_ptr_t taken;
    fed_idx_t alloc_entry;
    seen       = '0;
    taken      = '0;
    alloc_mask = '0;
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      alloc_entry                 = entry_of(tail_q + seen);
      fed_eau_alloc_d[slot].valid = eau_fed_sq_uop_d[slot] && (seen < free_count);
      fed_eau_alloc_d[slot].idx   = FED_IDX_W'(alloc_entry);
      if (fed_eau_alloc_d[slot].valid) begin
        taken = taken + fed_ptr_t'(1);
        if (eau_fed_alloc_en_d) begin
          alloc_mask[alloc_entry] = 1'b1;
        end
      end
      if (eau_fed_sq_uop_d[slot]) begin
        seen = seen + fed_ptr_t'(1);
      end
      fed_eau_tail_d[slot] = tail_q + taken;
    end
  end

  // ==========================================================================
  // Release at the store-queue head
  // ==========================================================================

  // Entries are in store-queue order but stores that found the ring full
  // have none, so each freed store-queue index is matched against the head.
  fed_idx_t  head_idx;
  fed_idx_t  next_idx;
  sq_idx_t   sq_head_next;
  logic      head_is_first;
  logic      head_is_second;
  logic      pop_first;
  logic      pop_second;
  fed_mask_t pop_mask;
  fed_ptr_t  head_next;

  assign head_idx = entry_of(head_q);
  assign next_idx = head_idx + fed_idx_t'(1);
  assign sq_head_next = (sq_fed_to_cb == 2'd0) ? sq_head_q : (sq_fed_to_cb == 2'd1) ? sq_idx_inc(
      sq_head_q
  ) : sq_idx_inc(
      sq_idx_inc(sq_head_q)
  );
  assign head_is_first = (sq_idx_q[head_idx] == sq_head_q);
  assign head_is_second = (sq_idx_q[head_idx] == sq_idx_inc(sq_head_q));
  assign pop_first      = valid_q[head_idx] &&
                          (((sq_fed_to_cb != 2'd0) && head_is_first) ||
                           ((sq_fed_to_cb == 2'd2) && head_is_second));
  assign pop_second     = pop_first && head_is_first && (sq_fed_to_cb == 2'd2) &&
                          valid_q[next_idx] &&
                          (sq_idx_q[next_idx] == sq_idx_inc(
      sq_head_q
  ));

  always_comb begin
    pop_mask = '0;
    if (pop_first) begin
      pop_mask[head_idx] = 1'b1;
    end
    if (pop_second) begin
      pop_mask[next_idx] = 1'b1;
    end
  end

  assign head_next = head_q + fed_ptr_t'(pop_first) + fed_ptr_t'(pop_second);

  // ==========================================================================
  // Commit pointer
  // ==========================================================================

  // Committed stores stay in the store queue through a full flush, and so do
  // their entries. The store-queue commit index is followed like its head,
  // and this cycle's commits are matched against the entries after the
  // commit pointer, which are in store-queue order.
  fed_ptr_t cmt_step;
  fed_ptr_t cmt_next;
  sq_idx_t  sq_cmt_next;

  always_comb begin
    logic run;
    run      = 1'b1;
    cmt_step = '0;
    for (int place = 0; place < DEC_WIDTH; place++) begin
      fed_ptr_t ptr;
      ptr = cmt_q + fed_ptr_t'(place);
      run = run && (ptr != tail_q) && valid_q[entry_of(ptr)] &&
          (sq_idx_offset(sq_idx_q[entry_of(ptr)], sq_cmt_q) < sq_idx_t'(eau_fed_st_commit));
      if (run) begin
        cmt_step = cmt_step + fed_ptr_t'(1);
      end
    end
  end

  assign cmt_next    = cmt_q + cmt_step;
  assign sq_cmt_next = sq_idx_add(sq_cmt_q, eau_fed_st_commit);

  // ==========================================================================
  // Pointers and valid bits
  // ==========================================================================

  fed_ptr_t  tail_next;
  fed_mask_t valid_next;

  always_comb begin
    if (eau_fed_flush) begin
      tail_next  = cmt_next;
      valid_next = valid_q & ~pop_mask & ring_mask(head_next, cmt_next);
    end else if (eau_fed_recover) begin
      tail_next  = eau_fed_restore_tail;
      valid_next = valid_q & ~pop_mask & ring_mask(head_next, eau_fed_restore_tail);
    end else begin
      tail_next  = eau_fed_alloc_en_d ? fed_eau_tail_d[DEC_WIDTH-1] : tail_q;
      valid_next = (valid_q & ~pop_mask) | alloc_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q    <= '0;
      tail_q    <= '0;
      cmt_q     <= '0;
      sq_head_q <= '0;
      sq_cmt_q  <= '0;
      valid_q   <= '0;
    end else begin
      head_q    <= head_next;
      tail_q    <= tail_next;
      cmt_q     <= cmt_next;
      sq_head_q <= sq_head_next;
      sq_cmt_q  <= sq_cmt_next;
      valid_q   <= valid_next;
    end
  end

  // ==========================================================================
  // Entry contents
  // ==========================================================================

  wd_fed_span_t resolve_span;

  assign resolve_span.line = sq_fed_resolve.paddr[PALEN-1:LINE_OFF_W];
  assign resolve_span.first = sq_fed_resolve.paddr[LINE_OFF_W-1:0];
  assign resolve_span.last  = LINE_END_W'(sq_fed_resolve.paddr[LINE_OFF_W-1:0]) +
                              LINE_END_W'(sq_fed_resolve.bytes);

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
    logic                  alloc_hit;
    logic                  early_hit;
    logic                  late_hit;
    logic [SLOT_SEL_W-1:0] alloc_slot;
    logic [SLOT_SEL_W-1:0] early_slot;
    logic [BYTE_CNT_W-1:0] got_sum;

    always_comb begin
      alloc_hit  = alloc_mask[entry];
      alloc_slot = '0;
      early_hit  = 1'b0;
      early_slot = '0;
      for (int slot = 0; slot < DEC_WIDTH; slot++) begin
        if (fed_eau_alloc_d[slot].valid && (fed_eau_alloc_d[slot].idx == FED_IDX_W'(entry))) begin
          alloc_slot = SLOT_SEL_W'(slot);
        end
        if (eau_fed_resolve_d3[slot].valid &&
            (eau_fed_resolve_d3[slot].idx == FED_IDX_W'(entry))) begin
          early_hit  = 1'b1;
          early_slot = SLOT_SEL_W'(slot);
        end
      end
    end

    assign late_hit = sq_fed_resolve.valid && valid_q[entry] && !resolved_q[entry] &&
                      (sq_idx_q[entry] == sq_fed_resolve.sq_idx);
    assign got_sum = got_q[entry] + sq_fed_resolve.bytes;

    // Control bits
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        resolved_q[entry]   <= 1'b0;
        low_valid_q[entry]  <= 1'b0;
        high_valid_q[entry] <= 1'b0;
        need_q[entry]       <= '0;
        got_q[entry]        <= '0;
      end else if (alloc_hit) begin
        resolved_q[entry]   <= !eau_fed_ranged_d[alloc_slot];
        low_valid_q[entry]  <= 1'b0;
        high_valid_q[entry] <= 1'b0;
        need_q[entry]       <= size_bytes(eau_fed_size_d[alloc_slot]);
        got_q[entry]        <= '0;
      end else if (early_hit) begin
        resolved_q[entry]   <= 1'b1;
        low_valid_q[entry]  <= eau_fed_resolve_d3[early_slot].low.valid;
        high_valid_q[entry] <= eau_fed_resolve_d3[early_slot].high.valid;
      end else if (late_hit) begin
        resolved_q[entry] <= (got_sum >= need_q[entry]);
        got_q[entry]      <= got_sum;
        if (low_valid_q[entry]) begin
          high_valid_q[entry] <= 1'b1;
        end else begin
          low_valid_q[entry] <= 1'b1;
        end
      end
    end

    // Data
    always_ff @(posedge clk_i) begin
      if (alloc_hit) begin
        sq_idx_q[entry] <= eau_fed_sq_idx_d[alloc_slot];
      end
      if (early_hit) begin
        low_q[entry]  <= eau_fed_resolve_d3[early_slot].low.span;
        high_q[entry] <= eau_fed_resolve_d3[early_slot].high.span;
      end else if (late_hit && !low_valid_q[entry]) begin
        low_q[entry] <= resolve_span;
      end else if (late_hit) begin
        high_q[entry] <= resolve_span;
      end
    end
  end

  // ==========================================================================
  // Load check
  // ==========================================================================

  // The older-store mask is taken in D+3 so that D+4 holds only the compares.
  // Entries released in between drop out through their valid bits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int slot = 0; slot < DEC_WIDTH; slot++) begin
        older_q[slot] <= eau_fed_ld_valid_d3[slot] ? ring_mask(head_q, eau_fed_ld_tail_d3[slot]) :
            '0;
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      fed_mask_t older;
      fed_mask_t open;
      fed_mask_t hit;
      older = older_q[slot] & valid_q;
      open  = older & ~resolved_q;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        hit[entry] = older[entry] && resolved_q[entry] &&
            ((low_valid_q[entry] && span_overlap(low_q[entry], eau_fed_ld_range_d4[slot].span)) ||
             (high_valid_q[entry] && span_overlap(high_q[entry], eau_fed_ld_range_d4[slot].span)));
      end
      fed_eau_unresolved_d4[slot] = eau_fed_ld_range_d4[slot].valid && (|open);
      fed_eau_overlap_d4[slot]    = eau_fed_ld_range_d4[slot].valid && (|hit);
    end
  end

  // Stores between decode and the commit buffer that hold no entry
  assign fed_eau_overflow_d4 = (sq_fed_inflight > (SQ_IDX_W + 1)'(occupancy));

endmodule
