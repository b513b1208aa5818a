// ============================================================================
// wd_fed_checker.sv  Disambiguator assertions
// ============================================================================

// bind wd_fed wd_fed_checker u_checker (.*);

module wd_fed_checker
  import wd_pkg::*;
  import wd_fed_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input logic                          eau_fed_alloc_en_d,
    input wd_fed_alloc_t [DEC_WIDTH-1:0] fed_eau_alloc_d,
    input logic          [DEC_WIDTH-1:0] eau_fed_ld_valid_d3,
    input fed_ptr_t      [DEC_WIDTH-1:0] eau_fed_ld_tail_d3,
    input wd_fed_range_t [DEC_WIDTH-1:0] eau_fed_ld_range_d4,
    input logic          [DEC_WIDTH-1:0] fed_eau_unresolved_d4,
    input logic          [DEC_WIDTH-1:0] fed_eau_overlap_d4,
    input logic          [   SQ_IDX_W:0] sq_fed_inflight,
    input logic                          eau_fed_recover,
    input logic                          eau_fed_flush,

    // Internal
    input fed_ptr_t                       head_q,
    input fed_ptr_t                       cmt_q,
    input fed_ptr_t                       occupancy,
    input logic         [FED_ENTRIES-1:0] valid_q,
    input logic         [FED_ENTRIES-1:0] resolved_q,
    input logic         [FED_ENTRIES-1:0] low_valid_q,
    input logic         [FED_ENTRIES-1:0] high_valid_q,
    input wd_fed_span_t [FED_ENTRIES-1:0] low_q,
    input wd_fed_span_t [FED_ENTRIES-1:0] high_q,
    input logic                           pop_first,
    input logic                           pop_second
);

  localparam int unsigned ENTRIES = FED_ENTRIES;

  typedef logic [PALEN:0] addr_ext_t;

  // Byte interval overlap on whole physical addresses
  function automatic logic bytes_overlap(wd_fed_span_t a, wd_fed_span_t b);
    addr_ext_t a_lo;
    addr_ext_t a_hi;
    addr_ext_t b_lo;
    addr_ext_t b_hi;
    a_lo = addr_ext_t'({a.line, a.first});
    a_hi = addr_ext_t'({a.line, 6'd0}) + addr_ext_t'(a.last);
    b_lo = addr_ext_t'({b.line, b.first});
    b_hi = addr_ext_t'({b.line, 6'd0}) + addr_ext_t'(b.last);
    return (a_lo < b_hi) && (b_lo < a_hi);
  endfunction

  // ==========================================================================
  // Ring
  // ==========================================================================

  logic [ENTRIES-1:0] ring;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      ring[entry] = (FED_IDX_W'(entry - int'(head_q[FED_IDX_W-1:0])) <
                     FED_IDX_W'(occupancy)) || (occupancy == fed_ptr_t'(ENTRIES));
    end
  end

  a_ring_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q == ring)
  else $error("disambiguator valid bits do not match head and tail");

  a_commit_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fed_ptr_t'(cmt_q - head_q) <= occupancy)
  else $error("disambiguator commit pointer outside the ring");

  a_ring_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy <= fed_ptr_t'(ENTRIES))
  else $error("disambiguator occupancy past its size");

  a_inflight_covers :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    sq_fed_inflight >= (SQ_IDX_W + 1)'(occupancy))
  else $error("more disambiguator entries than stores in flight");

  a_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_second |-> pop_first)
  else $error("second release without the first");

  // With an entry for every store-queue uop, the committed ones keep theirs
  a_flush_keeps_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eau_fed_flush && (sq_fed_inflight == (SQ_IDX_W + 1)'(occupancy))
      |=> (sq_fed_inflight == (SQ_IDX_W + 1)'(occupancy)))
  else $error("entries of committed stores lost in a flush");

  a_resolved_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (high_valid_q & ~low_valid_q) == '0)
  else $error("second part recorded without the first");

  // ==========================================================================
  // No load passes an older overlapping or open store
  // ==========================================================================

  // Age is recomputed from the pointers, apart from the mask the design keeps
  fed_ptr_t [DEC_WIDTH-1:0] ld_tail_q;
  fed_ptr_t                 head_d3_q;
  logic     [DEC_WIDTH-1:0] ld_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ld_tail_q  <= '0;
      head_d3_q  <= '0;
      ld_valid_q <= '0;
    end else begin
      ld_tail_q  <= eau_fed_ld_tail_d3;
      head_d3_q  <= head_q;
      ld_valid_q <= eau_fed_ld_valid_d3 & {DEC_WIDTH{!eau_fed_recover && !eau_fed_flush}};
    end
  end

  for (genvar slot = 0; slot < DEC_WIDTH; slot++) begin : g_slot
    logic [ENTRIES-1:0] older;
    logic               older_open;
    logic               older_overlap;

    always_comb begin
      fed_ptr_t span;
      span          = ld_tail_q[slot] - head_d3_q;
      older_open    = 1'b0;
      older_overlap = 1'b0;
      for (int entry = 0; entry < ENTRIES; entry++) begin
        older[entry] = valid_q[entry] &&
                       (fed_ptr_t'(FED_IDX_W'(entry - int'(head_d3_q[FED_IDX_W-1:0]))) < span);
        older_open |= older[entry] && !resolved_q[entry];
        older_overlap |= older[entry] && resolved_q[entry] && ((low_valid_q[entry] && bytes_overlap(
            low_q[entry], eau_fed_ld_range_d4[slot].span
        )) || (high_valid_q[entry] && bytes_overlap(
            high_q[entry], eau_fed_ld_range_d4[slot].span
        )));
      end
    end

    a_no_older_overlap :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      ld_valid_q[slot] && eau_fed_ld_range_d4[slot].valid && !fed_eau_overlap_d4[slot]
        |-> !older_overlap)
    else $error("slot %0d: load cleared past an older resolved store that overlaps it", slot);

    a_no_older_open :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      ld_valid_q[slot] && eau_fed_ld_range_d4[slot].valid && !fed_eau_unresolved_d4[slot]
        |-> !older_open)
    else $error("slot %0d: load cleared past an older unresolved store", slot);

    a_alloc_order :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      eau_fed_alloc_en_d && fed_eau_alloc_d[slot].valid |-> !valid_q[fed_eau_alloc_d[slot].idx])
    else $error("slot %0d: allocation over a live entry", slot);
  end

  c_overlap_seen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |fed_eau_overlap_d4);

  c_high_part :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(high_valid_q & resolved_q));

endmodule
