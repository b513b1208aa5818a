// ============================================================================
// wd_lq_order.sv  Snoop and store-order checks, replay requests
// ============================================================================

// Entry and port structs are read field by field
/* verilator lint_off UNUSEDSIGNAL */
module wd_lq_order
  import wd_pkg::*;
  import wd_lq_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input wd_lq_static_t [LQ_ENTRIES-1:0] lq_order_static,
    input wd_lq_ctrl_t   [LQ_ENTRIES-1:0] lq_order_ctrl,
    input wd_lq_data_t   [LQ_ENTRIES-1:0] lq_order_data,
    input lq_ptr_t                        lq_order_head,
    input logic          [LQ_ENTRIES-1:0] lq_order_kill,
    input logic          [LQ_ENTRIES-1:0] lq_order_commit,

    // Events
    input wd_line_inval_t [   NUM_INVAL-1:0] mhu_order_inval,
    input wd_st_resolve_t                    sq_order_resolve,
    input wd_claim_ld_t   [   DEC_WIDTH-1:0] eau_order_claim,
    input wd_lq_update_t  [NUM_LD_PIPES-1:0] pipe_order_update,
    input logic           [NUM_LD_PIPES-1:0] pipe_order_e3_hit,
    input lq_idx_t        [NUM_LD_PIPES-1:0] pipe_order_e3_idx,

    output wd_replay_t order_core_replay
);

  logic [LQ_ENTRIES-1:0] inval_hit;
  logic [LQ_ENTRIES-1:0] resolve_hit;
  logic [LQ_ENTRIES-1:0] inflight_hit;
  logic [LQ_ENTRIES-1:0] e3_hit;
  logic [LQ_ENTRIES-1:0] candidate;
  logic [LQ_ENTRIES-1:0] pending_d;
  logic [LQ_ENTRIES-1:0] pending_q;
  logic [LQ_ENTRIES-1:0] pending_clear;
  logic [LQ_ENTRIES-1:0] at_or_after_head;

  // ==========================================================================
  // Search of performed loads
  // ==========================================================================

  line_addr_t store_line;
  logic [6:0] store_low;
  logic [6:0] store_high;

  assign store_line = sq_order_resolve.paddr[PALEN-1:LINE_OFF_W];
  assign store_low  = {1'b0, sq_order_resolve.paddr[LINE_OFF_W-1:0]};
  assign store_high = store_low + {3'b0, sq_order_resolve.bytes};

  always_comb begin
    for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
      line_addr_t       line_a;
      logic       [6:0] load_low;
      logic       [6:0] load_high;
      logic             performed;
      logic             overlap_a;
      logic             overlap_b;

      line_a    = lq_order_data[entry].paddr[PALEN-1:LINE_OFF_W];
      load_low  = {1'b0, lq_order_data[entry].paddr[LINE_OFF_W-1:0]};
      load_high = load_low + {3'b0, size_bytes(lq_order_static[entry].size)};
      performed = lq_order_ctrl[entry].valid && lq_order_ctrl[entry].perf;

      // snoop invalidation or eviction
      inval_hit[entry] = 1'b0;
      for (int port = 0; port < NUM_INVAL; port++) begin
        inval_hit[entry] |= performed && mhu_order_inval[port].valid
            && (line_a == mhu_order_inval[port].line
                || (lq_order_ctrl[entry].line_b_valid
                    && lq_order_data[entry].line_b == mhu_order_inval[port].line));
      end

      // older store resolved over it; the second part starts at line offset 0
      overlap_a = line_a == store_line && store_low < load_high && load_low < store_high;
      overlap_b = lq_order_ctrl[entry].line_b_valid
               && lq_order_data[entry].line_b == store_line
               && store_low + 7'(LINE_BYTES) < load_high;
      resolve_hit[entry] = performed && !lq_order_ctrl[entry].claimed
                        && sq_order_resolve.valid
                        && sq_older(sq_order_resolve.sq_ptr, lq_order_static[entry].sq_tail) &&
          (overlap_a || overlap_b);
    end
  end

  // ==========================================================================
  // Accesses in flight in this cycle
  // ==========================================================================

  // A claim reads the stack cache in the cycle it is made, so it is checked
  // against this cycle's invalidations before its performed bit is visible.
  // A load in E4 is marked whatever its outcome, and the replay is dropped at
  // the port if the load did not perform.
  always_comb begin
    inflight_hit = '0;
    e3_hit       = '0;
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      for (int port = 0; port < NUM_INVAL; port++) begin
        if (eau_order_claim[slot].valid && mhu_order_inval[port].valid
            && eau_order_claim[slot].paddr[PALEN-1:LINE_OFF_W] == mhu_order_inval[port].line)
        begin
          inflight_hit[eau_order_claim[slot].lq_idx] = 1'b1;
        end
      end
    end
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      if (pipe_order_update[pipe].valid && pipe_order_update[pipe].replay) begin
        inflight_hit[pipe_order_update[pipe].lq_idx] = 1'b1;
      end
      if (pipe_order_e3_hit[pipe]) begin
        e3_hit[pipe_order_e3_idx[pipe]] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Pending replays, oldest first
  // ==========================================================================

  localparam int unsigned PICKS = 2;

  // Oldest member of a set, with the head entry first
  function automatic logic [LQ_ENTRIES-1:0] oldest_of(logic [LQ_ENTRIES-1:0] set,
                                                      logic [LQ_ENTRIES-1:0] from_head);
    logic [LQ_ENTRIES-1:0] upper;
    logic [LQ_ENTRIES-1:0] search;
    upper  = set & from_head;
    search = (|upper) ? upper : set;
    return search & (~search + LQ_ENTRIES'(1));
  endfunction

  function automatic lq_idx_t encode(logic [LQ_ENTRIES-1:0] onehot);
    lq_idx_t idx;
    idx = '0;
    for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
      if (onehot[entry]) begin
        idx = idx | LQ_IDX_W'(entry);
      end
    end
    return idx;
  endfunction

  logic    [     PICKS-1:0] pick_found;
  lq_idx_t [     PICKS-1:0] pick_idx;
  logic    [LQ_ENTRIES-1:0] pick_first;
  logic    [LQ_ENTRIES-1:0] pick_second;

  always_comb begin
    for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
      at_or_after_head[entry] = LQ_IDX_W'(entry) >= lq_order_head[LQ_IDX_W-1:0];
    end
  end

  // Hits of this cycle on performed loads and on loads in E4 take part in the
  // pick at once, so their replay is shown in the next cycle, before the core
  // can commit a load whose result it has already seen. A load that commits
  // or is squashed now gives way to the next one.
  assign candidate = (pending_q | inval_hit | resolve_hit | inflight_hit)
                   & ~lq_order_kill & ~lq_order_commit;

  // The two oldest are held, so that the second is shown when the core
  // commits the first in the cycle its replay would be shown.
  assign pick_first = oldest_of(candidate, at_or_after_head);
  assign pick_second = oldest_of(candidate & ~pick_first, at_or_after_head);

  assign pick_found[0] = |pick_first;
  assign pick_found[1] = |pick_second;
  assign pick_idx[0] = encode(pick_first);
  assign pick_idx[1] = encode(pick_second);

  // A load in E3 waits for its performed bit and joins the next pick. The
  // second pick leaves the pending set too, since a replay of the first
  // flushes it as well.
  always_comb begin
    pending_clear = pick_first | pick_second;
    pending_d = (candidate | e3_hit) & ~pending_clear & ~lq_order_kill & ~lq_order_commit;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_d;
    end
  end

  // ==========================================================================
  // Replay port
  // ==========================================================================

  logic    [PICKS-1:0] replay_valid_q;
  lq_idx_t [PICKS-1:0] replay_idx_q;
  logic    [PICKS-1:0] replay_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_valid_q <= '0;
    end else begin
      replay_valid_q <= pick_found;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int pick = 0; pick < PICKS; pick++) begin
      if (pick_found[pick]) begin
        replay_idx_q[pick] <= pick_idx[pick];
      end
    end
  end

  // A replay is withdrawn when its load commits or is squashed in this cycle,
  // and when a load marked in E3 or E4 did not perform, since its reissue
  // will see the event.
  always_comb begin
    for (int pick = 0; pick < PICKS; pick++) begin
      replay_live[pick] = replay_valid_q[pick] && lq_order_ctrl[replay_idx_q[pick]].valid
                       && lq_order_ctrl[replay_idx_q[pick]].perf
                       && !lq_order_kill[replay_idx_q[pick]]
                       && !lq_order_commit[replay_idx_q[pick]];
    end
    order_core_replay = '0;
    order_core_replay.valid = |replay_live;
    order_core_replay.rob_tag = replay_live[0] ? lq_order_static[replay_idx_q[0]].rob_tag
                                               : lq_order_static[replay_idx_q[1]].rob_tag;
  end

endmodule
