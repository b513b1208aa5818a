// ============================================================================
// wd_mhu_arb.sv  MSHR picks for lookups, requests, fills, wakes and acks
// ============================================================================

module wd_mhu_arb
  import wd_pkg::*;
  import wd_mhu_pkg::*;
#(
    parameter bit STACK_CACHE = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    // MSHR entries, of which the picks read the control fields
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_entry_t [MSHR_ENTRIES-1:0] mshr_arb_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // Lines that the writeback buffer and the snoop slots keep
    input logic       [ WB_ENTRIES-1:0] wb_arb_busy,
    input line_addr_t [ WB_ENTRIES-1:0] wb_arb_line,
    input logic       [SNOOP_SLOTS-1:0] snoop_arb_open,
    input line_addr_t [SNOOP_SLOTS-1:0] snoop_arb_line,

    // Lookups of the other cache
    output mshr_lookup_t arb_coh_lookup_dc,
    input  logic         coh_arb_lookup_dc_taken,
    output mshr_lookup_t arb_coh_lookup_sc,
    input  logic         coh_arb_lookup_sc_taken,

    // GetS and GetM, wakes and grant acknowledgements
    output l2_get_t       arb_l2_get,
    input  logic          l2_arb_get_taken,
    output wd_mshr_wake_t arb_all_wake,
    output mshr_ack_t     arb_l2_ack,
    input  logic          l2_arb_ack_taken,

    // Fill ports
    input  logic      mshr_arb_fill_dc_start,
    input  logic      mshr_arb_fill_sc_start,
    output logic      arb_mshr_fill_dc_due,
    output logic      arb_mshr_fill_sc_due,
    output mshr_idx_t arb_mshr_fill_dc_pick,
    output mshr_idx_t arb_mshr_fill_sc_pick
);

  function automatic logic wb_holds(line_addr_t line);
    logic found;
    found = 1'b0;
    for (int wb = 0; wb < WB_ENTRIES; wb++) begin
      if (wb_arb_busy[wb] && (wb_arb_line[wb] == line)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // The L2 must see the answer to a snoop of the line before the request
  function automatic logic snoop_holds(line_addr_t line);
    logic found;
    found = 1'b0;
    for (int slot = 0; slot < SNOOP_SLOTS; slot++) begin
      if (snoop_arb_open[slot] && (snoop_arb_line[slot] == line)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  logic      [MSHR_ENTRIES-1:0] want_lookup_dc;
  logic      [MSHR_ENTRIES-1:0] want_lookup_sc;
  logic      [MSHR_ENTRIES-1:0] want_request;
  logic      [MSHR_ENTRIES-1:0] want_fill_dc;
  logic      [MSHR_ENTRIES-1:0] want_fill_sc;
  logic      [MSHR_ENTRIES-1:0] want_wake;
  logic      [MSHR_ENTRIES-1:0] want_ack;
  mshr_idx_t                    request_rr_q;
  mshr_idx_t                    lookup_dc_rr_q;
  mshr_idx_t                    lookup_sc_rr_q;
  mshr_idx_t                    wake_rr_q;
  mshr_idx_t                    ack_rr_q;

  // The other cache is looked up for a migration and the requesting cache
  // itself for the S hint. They are different ports, so one MSHR never has
  // two lookups at one cache.
  logic      [MSHR_ENTRIES-1:0] want_own;

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      want_own[idx] = (mshr_arb_entry[idx].own_read == OWN_DUE)
                   && (mshr_arb_entry[idx].phase inside {MS_LOOKUP, MS_PROBE, MS_REQUEST});
      want_lookup_dc[idx] = ((mshr_arb_entry[idx].phase == MS_LOOKUP)
                             && mshr_arb_entry[idx].to_stack)
                         || (want_own[idx] && !mshr_arb_entry[idx].to_stack);
      want_lookup_sc[idx] = ((mshr_arb_entry[idx].phase == MS_LOOKUP)
                             && !mshr_arb_entry[idx].to_stack)
                         || (want_own[idx] && mshr_arb_entry[idx].to_stack);
      want_request[idx] = (mshr_arb_entry[idx].phase == MS_REQUEST)
                       && !wb_holds(mshr_arb_entry[idx].line)
                       && !snoop_holds(mshr_arb_entry[idx].line)
                       && (mshr_arb_entry[idx].own_read == OWN_NONE)
                       && !mshr_arb_entry[idx].ack_due;
      want_fill_dc[idx] = (mshr_arb_entry[idx].phase == MS_FILL) && !mshr_arb_entry[idx].to_stack;
      want_fill_sc[idx] = (mshr_arb_entry[idx].phase == MS_FILL) && mshr_arb_entry[idx].to_stack;
      want_wake[idx] = mshr_arb_entry[idx].wake_due;
      want_ack[idx] = mshr_arb_entry[idx].ack_due;
    end
  end

  // Lookups, requests, wakes and acknowledgements each rotate from the entry
  // after the last one served, so a requester waits for 15 others at most.
  function automatic mshr_idx_t rotate_pick(logic [MSHR_ENTRIES-1:0] mask, mshr_idx_t start);
    logic      [2*MSHR_ENTRIES-1:0] doubled;
    logic      [  MSHR_ENTRIES-1:0] shifted;
    mshr_idx_t                      found;
    doubled = {mask, mask};
    shifted = MSHR_ENTRIES'(doubled >> start);
    found   = start + first_set(shifted);
    return found;
  endfunction

  mshr_idx_t lookup_dc_idx;
  mshr_idx_t lookup_sc_idx;
  mshr_idx_t request_idx;
  mshr_idx_t wake_idx;
  mshr_idx_t ack_idx;

  assign lookup_dc_idx = rotate_pick(want_lookup_dc, lookup_dc_rr_q);
  assign lookup_sc_idx = rotate_pick(want_lookup_sc, lookup_sc_rr_q);

  // A request or acknowledgement offered and not taken is offered again
  logic      get_held_q;
  mshr_idx_t get_held_idx_q;
  logic      ack_held_q;
  mshr_idx_t ack_held_idx_q;

  assign request_idx = get_held_q ? get_held_idx_q : rotate_pick(want_request, request_rr_q);
  assign wake_idx    = rotate_pick(want_wake, wake_rr_q);
  assign ack_idx     = ack_held_q ? ack_held_idx_q : rotate_pick(want_ack, ack_rr_q);

  always_comb begin
    arb_coh_lookup_dc       = '0;
    arb_coh_lookup_dc.valid = live_i && |want_lookup_dc;
    arb_coh_lookup_dc.mshr  = lookup_dc_idx;
    arb_coh_lookup_dc.line  = mshr_arb_entry[lookup_dc_idx].line;
    arb_coh_lookup_dc.own   = !mshr_arb_entry[lookup_dc_idx].to_stack;
    arb_coh_lookup_sc       = '0;
    arb_coh_lookup_sc.valid = live_i && STACK_CACHE && |want_lookup_sc;
    arb_coh_lookup_sc.mshr  = lookup_sc_idx;
    arb_coh_lookup_sc.line  = mshr_arb_entry[lookup_sc_idx].line;
    arb_coh_lookup_sc.own   = mshr_arb_entry[lookup_sc_idx].to_stack;
  end

  always_comb begin
    arb_l2_get        = '0;
    arb_l2_get.valid  = live_i && (get_held_q || |want_request);
    arb_l2_get.mshr   = request_idx;
    arb_l2_get.line   = mshr_arb_entry[request_idx].line;
    arb_l2_get.want_m = mshr_arb_entry[request_idx].want_m;
    arb_l2_get.hint   = mshr_arb_entry[request_idx].want_m && mshr_arb_entry[request_idx].hint;
  end

  always_comb begin
    arb_all_wake       = '0;
    arb_all_wake.valid = live_i && |want_wake;
    arb_all_wake.mshr  = wake_idx;
    arb_all_wake.error = mshr_arb_entry[wake_idx].wake_error;
    arb_l2_ack         = '0;
    arb_l2_ack.valid   = live_i && |want_ack;
    arb_l2_ack.mshr    = ack_idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_rr_q   <= '0;
      lookup_dc_rr_q <= '0;
      lookup_sc_rr_q <= '0;
      wake_rr_q      <= '0;
      ack_rr_q       <= '0;
      get_held_q     <= 1'b0;
      get_held_idx_q <= '0;
      ack_held_q     <= 1'b0;
      ack_held_idx_q <= '0;
    end else begin
      if (arb_coh_lookup_dc.valid && coh_arb_lookup_dc_taken) begin
        lookup_dc_rr_q <= lookup_dc_idx + 1'b1;
      end
      if (arb_coh_lookup_sc.valid && coh_arb_lookup_sc_taken) begin
        lookup_sc_rr_q <= lookup_sc_idx + 1'b1;
      end
      if (arb_l2_get.valid && l2_arb_get_taken) begin
        request_rr_q <= request_idx + 1'b1;
      end
      if (arb_all_wake.valid) begin
        wake_rr_q <= wake_idx + 1'b1;
      end
      if (arb_l2_ack.valid && l2_arb_ack_taken) begin
        ack_rr_q <= ack_idx + 1'b1;
      end
      get_held_q     <= arb_l2_get.valid && !l2_arb_get_taken;
      get_held_idx_q <= request_idx;
      ack_held_q     <= arb_l2_ack.valid && !l2_arb_ack_taken;
      ack_held_idx_q <= ack_idx;
    end
  end

  // Each fill port rotates from the entry after its last fill, so a grant
  // waits at most one fill of every other entry while snoops or writeback
  // space hold the port back.
  mshr_idx_t fill_dc_rr_q;
  mshr_idx_t fill_sc_rr_q;

  assign arb_mshr_fill_dc_pick = rotate_pick(want_fill_dc, fill_dc_rr_q);
  assign arb_mshr_fill_sc_pick = rotate_pick(want_fill_sc, fill_sc_rr_q);
  assign arb_mshr_fill_dc_due  = |want_fill_dc;
  assign arb_mshr_fill_sc_due  = |want_fill_sc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_dc_rr_q <= '0;
      fill_sc_rr_q <= '0;
    end else begin
      if (mshr_arb_fill_dc_start) begin
        fill_dc_rr_q <= arb_mshr_fill_dc_pick + 1'b1;
      end
      if (mshr_arb_fill_sc_start) begin
        fill_sc_rr_q <= arb_mshr_fill_sc_pick + 1'b1;
      end
    end
  end

endmodule
