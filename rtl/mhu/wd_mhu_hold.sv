// ============================================================================
// wd_mhu_hold.sv  Snoop holds of atomics, reservations and load installs
// ============================================================================

module wd_mhu_hold
  import wd_pkg::*;
  import wd_mhu_pkg::*;
#(
    parameter int unsigned ENTRIES = MSHR_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // MSHR entries and their next state, of which the holds read a few
    // fields
    /* verilator lint_off UNUSEDSIGNAL */
    input mshr_entry_t [MSHR_ENTRIES-1:0] mshr_hold_entry,
    input mshr_entry_t [MSHR_ENTRIES-1:0] mshr_hold_entry_next,
    /* verilator lint_on UNUSEDSIGNAL */

    // Atomic misses, installs and reservation events
    input logic          cache_hold_st_miss,
    input logic          dc_hold_st_from_cb,
    input wd_miss_rsp_t  mshr_hold_st_miss_rsp,
    input wd_fill_done_t dc_hold_fill_done,
    input wd_fill_done_t sc_hold_fill_done,
    input logic          sq_hold_atomic_done,
    input wd_resv_t      dc_hold_resv,

    // The holds look at the line of the offered snoop only
    /* verilator lint_off UNUSEDSIGNAL */
    input wd_l2_snp_t l2_hold_snp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       snoop_hold_accept,

    // Holds
    output logic                            hold_snoop_hold,
    output line_addr_t                      hold_snoop_hold_line,
    output logic                            hold_snoop_load_hold,
    output wd_way_hold_t [MSHR_ENTRIES-1:0] hold_dc_load_hold,
    output wd_way_hold_t [MSHR_ENTRIES-1:0] hold_sc_load_hold
);

  // ==========================================================================
  // Snoop hold for atomics and the LR reservation
  // ==========================================================================

  // One line is held at a time. A line installed for an atomic keeps snoops
  // to it off the port until the atomic completes. Without it, a snoop
  // waiting behind the grant takes the line before the read-modify-write and
  // the atomic can restart forever. An LR holds its line from its lookup and
  // then while its reservation is set, so that the SC of a constrained loop
  // is not failed by a second agent. Every kind is bounded by its count.
  logic                    install_start;
  line_addr_t              install_line;

  // MSHR the atomic waits on
  logic                    atomic_miss;
  logic                    atomic_wait;
  mshr_idx_t               atomic_wait_idx;
  logic                    atomic_wait_q;
  mshr_idx_t               atomic_wait_idx_q;

  // The atomic is tracked apart from the first waiter, because a younger
  // load of the line can miss first and the atomic then merges into its
  // MSHR. A miss accepted in the cycle of the install counts as well.
  assign atomic_miss     = cache_hold_st_miss && !dc_hold_st_from_cb
                        && mshr_hold_st_miss_rsp.accepted;
  assign atomic_wait     = atomic_miss || atomic_wait_q;
  assign atomic_wait_idx = atomic_miss ? mshr_hold_st_miss_rsp.mshr
                                       : atomic_wait_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_wait_q     <= 1'b0;
      atomic_wait_idx_q <= '0;
    end else begin
      atomic_wait_q     <= atomic_wait && !sq_hold_atomic_done
                        && (mshr_hold_entry_next[atomic_wait_idx].phase inside {MS_LOOKUP, MS_PROBE,
                                                                   MS_REQUEST, MS_WAIT, MS_BEAT,
                                                                   MS_FILL, MS_FILLING});
      atomic_wait_idx_q <= atomic_wait_idx;
    end
  end

  // Held only when installed in the data cache, where the atomic runs, and
  // in M or E. An install in S asks again for M, or leaves the atomic to miss
  // again if a load's GetS was already sent. A stack-cache install of a line
  // the atomic merged into still has to migrate, which can take longer than
  // the hold. An install in M or E always takes its MSHR to MS_HOLD, so the
  // start reads no next state.
  assign install_start = dc_hold_fill_done.valid && atomic_wait
                      && (dc_hold_fill_done.mshr == atomic_wait_idx)
                      && (mshr_hold_entry[dc_hold_fill_done.mshr].state inside {MESI_M, MESI_E});
  assign install_line = mshr_hold_entry[dc_hold_fill_done.mshr].line;

  logic                    hold_q;
  hold_kind_e              hold_kind_q;
  line_addr_t              hold_line_q;
  logic [HOLD_COUNT_W-1:0] hold_count_q;
  logic                    hold_sc_seen_q;
  logic                    owed_q;
  line_addr_t              owed_line_q;

  // Events on the held line
  logic                    look_here;
  logic                    resv_here;
  logic                    offered_here;
  logic                    offered_owed;

  // Snoop owed by an ended load hold, and a snoop refused by an open one,
  // from the section below
  logic                    load_owed_offered;
  logic                    load_refusing;
  line_addr_t              load_owed_line_q;

  assign look_here    = dc_hold_resv.look && (dc_hold_resv.look_line == hold_line_q);
  assign resv_here    = dc_hold_resv.valid && (dc_hold_resv.line == hold_line_q);
  assign offered_here = l2_hold_snp.valid && (l2_hold_snp.line == hold_line_q);
  assign offered_owed = owed_q && l2_hold_snp.valid && (l2_hold_snp.line == owed_line_q);

  // Hand-overs on the held line, which go ahead of the count. The LR's
  // lookup keeps the count of its install, its reservation starts afresh,
  // and the SC of the reservation restarts the count once.
  logic                    to_lookup;
  logic                    to_reserve;
  logic                    sc_extend;
  logic                    kind_done;
  logic                    hold_end;

  assign to_lookup  = hold_q && (hold_kind_q == HOLD_INSTALL) && look_here;
  assign to_reserve = hold_q && (hold_kind_q != HOLD_RESERVE) && dc_hold_resv.set
                   && (dc_hold_resv.line == hold_line_q);
  assign sc_extend  = hold_q && (hold_kind_q == HOLD_RESERVE) && dc_hold_resv.sc_start
                   && resv_here && !hold_sc_seen_q;

  always_comb begin
    unique case (hold_kind_q)
      HOLD_INSTALL: kind_done = sq_hold_atomic_done;
      HOLD_LOOKUP:  kind_done = !look_here && !resv_here;
      default:      kind_done = !resv_here;
    endcase
  end

  assign hold_end = hold_q && !to_reserve && !sc_extend
                 && (kind_done || (hold_count_q == '0));

  // New holds, one a cycle. A start on the held line changes nothing, also
  // in the hold's last cycle, so a second LR of the reserved line can neither
  // stretch the hold nor chain a new one onto it.
  logic                    start_valid;
  hold_kind_e              start_kind;
  line_addr_t              start_line;
  logic                    start_blocked;
  logic                    new_start;
  logic                    chain_end;

  always_comb begin
    start_valid = 1'b1;
    start_kind  = HOLD_INSTALL;
    start_line  = install_line;
    if (dc_hold_resv.set) begin
      start_kind = HOLD_RESERVE;
      start_line = dc_hold_resv.line;
    end else if (dc_hold_resv.look_start) begin
      start_kind = HOLD_LOOKUP;
      start_line = dc_hold_resv.look_line;
    end else if (!install_start) begin
      start_valid = 1'b0;
    end
  end

  // A snoop refused by a hold that ends goes ahead of the next hold of its
  // line, so holds cannot follow one another on a line for ever. A snoop
  // that a load hold refuses keeps the shared hold off its line as well,
  // whether or not the load hold ends in this cycle, so the start depends
  // on registered holds and not on the MSHRs' next state.
  assign start_blocked = (offered_owed && (start_line == owed_line_q))
                      || (load_owed_offered && (start_line == load_owed_line_q))
                      || (load_refusing && (start_line == l2_hold_snp.line))
                      || (hold_end && offered_here && (start_line == hold_line_q));
  assign new_start     = start_valid && !start_blocked
                      && !(hold_q && (start_line == hold_line_q));
  assign chain_end     = hold_end || (hold_q && new_start);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q         <= 1'b0;
      hold_kind_q    <= HOLD_INSTALL;
      hold_line_q    <= '0;
      hold_count_q   <= '0;
      hold_sc_seen_q <= 1'b0;
    end else if (new_start) begin
      hold_q         <= 1'b1;
      hold_kind_q    <= start_kind;
      hold_line_q    <= start_line;
      hold_count_q   <= (start_kind == HOLD_RESERVE) ? HOLD_COUNT_W'(LRSC_HOLD - 1)
                                                      : HOLD_COUNT_W'(ATOMIC_HOLD - 1);
      hold_sc_seen_q <= 1'b0;
    end else if (hold_end) begin
      hold_q <= 1'b0;
    end else if (to_reserve) begin
      hold_kind_q  <= HOLD_RESERVE;
      hold_count_q <= HOLD_COUNT_W'(LRSC_HOLD - 1);
    end else if (sc_extend) begin
      hold_count_q   <= HOLD_COUNT_W'(ATOMIC_HOLD - 1);
      hold_sc_seen_q <= 1'b1;
    end else if (hold_q) begin
      hold_count_q <= hold_count_q - 1'b1;
      if (to_lookup) begin
        hold_kind_q <= HOLD_LOOKUP;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q      <= 1'b0;
      owed_line_q <= '0;
    end else if (chain_end && offered_here) begin
      owed_q      <= 1'b1;
      owed_line_q <= hold_line_q;
    end else if (owed_q && (!offered_owed || snoop_hold_accept)) begin
      owed_q <= 1'b0;
    end
  end

  assign hold_snoop_hold      = hold_q;
  assign hold_snoop_hold_line = hold_line_q;

  // ==========================================================================
  // Snoop hold for the install of a load or a commit-buffer write
  // ==========================================================================

  // A line installed for the miss of a load or a commit-buffer write, its
  // first waiter, keeps snoops of that line waiting until the waiter is
  // done or gone, or for LOAD_HOLD cycles. Without it, a snoop offered right
  // after every grant acknowledgement takes the line before the woken access
  // retries, and the access misses for ever. Any number of entries can hold
  // at once, so each keeps its own flag and count. The load_ names cover
  // both kinds.
  logic [MSHR_ENTRIES-1:0]                   load_hold_q;
  logic [MSHR_ENTRIES-1:0][LOAD_COUNT_W-1:0] load_count_q;
  logic [MSHR_ENTRIES-1:0]                   load_install;
  logic [MSHR_ENTRIES-1:0]                   load_start;
  logic [MSHR_ENTRIES-1:0]                   load_end;
  logic [MSHR_ENTRIES-1:0]                   load_offered;
  logic                                      load_owed_q;

  assign load_owed_offered = load_owed_q && l2_hold_snp.valid
                          && (l2_hold_snp.line == load_owed_line_q);

  // A start is refused on a line owed a snoop by an ended hold of either
  // kind, also in the cycle the hold ends. Two entries never share a line,
  // so a load hold that ends cannot meet a load start of its line. An
  // install enters MS_HOLD unless its MSHR asks again for M, and only then
  // starts no hold.
  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      load_offered[idx] = l2_hold_snp.valid && (l2_hold_snp.line == mshr_hold_entry[idx].line);
      load_install[idx] = (dc_hold_fill_done.valid && (dc_hold_fill_done.mshr == mshr_idx_t'(idx)))
                       || (sc_hold_fill_done.valid && (sc_hold_fill_done.mshr == mshr_idx_t'(idx)));
      load_start[idx] = (idx < ENTRIES) && load_install[idx]
                     && (mshr_hold_entry[idx].waiter inside {WAITER_LOAD, WAITER_STORE})
                     && !(mshr_hold_entry[idx].want_m && (mshr_hold_entry[idx].state == MESI_S))
                     && !(load_owed_offered && (mshr_hold_entry[idx].line == load_owed_line_q))
                     && !(offered_owed && (mshr_hold_entry[idx].line == owed_line_q))
                     && !(hold_end && offered_here && (mshr_hold_entry[idx].line == hold_line_q));
      load_end[idx] = load_hold_q[idx]
                   && ((mshr_hold_entry_next[idx].phase != MS_HOLD)
                       || (mshr_hold_entry_next[idx].waiter != mshr_hold_entry[idx].waiter)
                       || (load_count_q[idx] == '0));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_hold_q  <= '0;
      load_count_q <= '0;
    end else begin
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        if (load_start[idx]) begin
          load_hold_q[idx]  <= 1'b1;
          load_count_q[idx] <= LOAD_COUNT_W'(LOAD_HOLD - 1);
        end else if (load_end[idx]) begin
          load_hold_q[idx] <= 1'b0;
        end else if (load_hold_q[idx]) begin
          load_count_q[idx] <= load_count_q[idx] - 1'b1;
        end
      end
    end
  end

  // Way of each install, kept for the victim picks of the caches. The set
  // comes from the entry's line, which stays put while it holds.
  logic [MSHR_ENTRIES-1:0][CACHE_WAY_W-1:0] load_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_way_q <= '0;
    end else begin
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        if (load_start[idx]) begin
          load_way_q[idx] <= mshr_hold_entry[idx].to_stack ? sc_hold_fill_done.way
                                                           : dc_hold_fill_done.way;
        end
      end
    end
  end

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      hold_dc_load_hold[idx].valid = load_hold_q[idx] && !mshr_hold_entry[idx].to_stack;
      hold_dc_load_hold[idx].set   = CACHE_SET_W'(mshr_hold_entry[idx].line);
      hold_dc_load_hold[idx].way   = load_way_q[idx];
      hold_sc_load_hold[idx].valid = load_hold_q[idx] && mshr_hold_entry[idx].to_stack;
      hold_sc_load_hold[idx].set   = CACHE_SET_W'(mshr_hold_entry[idx].line);
      hold_sc_load_hold[idx].way   = load_way_q[idx];
    end
  end

  // A snoop refused by a load hold that ends goes ahead of the next hold of
  // its line
  logic load_owed_set;

  assign load_owed_set = |(load_end & load_offered);
  assign load_refusing = |(load_hold_q & load_offered);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_owed_q      <= 1'b0;
      load_owed_line_q <= '0;
    end else if (load_owed_set) begin
      load_owed_q      <= 1'b1;
      load_owed_line_q <= l2_hold_snp.line;
    end else if (load_owed_q && (!load_owed_offered || snoop_hold_accept)) begin
      load_owed_q <= 1'b0;
    end
  end

  // The snoop port's ready is an input-to-output path, so the compare with
  // every entry's line is registered and used from the second cycle of an
  // offer, which stays unchanged until it is taken. While any load hold is
  // open, ready is low in the first cycle of an offer. A held entry had the
  // same line in the previous cycle, because it was filling or holding.
  logic                    offer_seen_q;
  logic [MSHR_ENTRIES-1:0] offer_match_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_seen_q  <= 1'b0;
      offer_match_q <= '0;
    end else begin
      offer_seen_q  <= l2_hold_snp.valid && !snoop_hold_accept;
      offer_match_q <= load_offered;
    end
  end

  assign hold_snoop_load_hold = |load_hold_q && (!offer_seen_q || |(load_hold_q & offer_match_q));

endmodule
