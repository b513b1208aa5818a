// ============================================================================
// wd_lq_order.sv  Snoop and store-order checks, replay requests
// ============================================================================

// Entry and port structs are read field by field
/* verilator lint_off UNUSEDSIGNAL */
module wd_lq_order
  import wd_pkg::*;
  import wd_lq_pkg::*;
#(
    parameter int unsigned ENTRIES = LQ_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    input wd_lq_static_t [ENTRIES-1:0] lq_order_static,
    input wd_lq_ctrl_t   [ENTRIES-1:0] lq_order_ctrl,
    input wd_lq_data_t   [ENTRIES-1:0] lq_order_data,
    input lq_ptr_t                     lq_order_head,
    input logic          [ENTRIES-1:0] lq_order_kill,
    input logic          [ENTRIES-1:0] lq_order_commit,
    input logic          [        2:0] lq_order_commit_count,
    input logic          [ENTRIES-1:0] lq_order_read_empty,
    input logic          [ENTRIES-1:0] lq_order_sc_empty,

    // Events
    input wd_line_inval_t [   NUM_INVAL-1:0] mhu_order_inval,
    input wd_st_resolve_t                    sq_order_resolve,
    input wd_lq_update_t  [NUM_LD_PIPES-1:0] pipe_order_update,
    input logic           [NUM_LD_PIPES-1:0] pipe_order_e3_hit,
    input lq_idx_t        [NUM_LD_PIPES-1:0] pipe_order_e3_idx,

    output wd_replay_t               order_core_replay,
    output logic       [ENTRIES-1:0] order_lq_pending
);

  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  typedef logic [ENTRY_W-1:0] entry_t;

  function automatic entry_t entry_of(lq_idx_t idx);
    return idx[ENTRY_W-1:0];
  endfunction

  logic       [  ENTRIES-1:0] inval_hit;
  logic       [  ENTRIES-1:0] resolve_hit;
  logic       [  ENTRIES-1:0] inflight_hit;
  logic       [  ENTRIES-1:0] e3_hit;
  logic       [  ENTRIES-1:0] marked;
  logic       [  ENTRIES-1:0] pending_d;
  logic       [  ENTRIES-1:0] pending_q;
  logic       [  ENTRIES-1:0] stand_d;
  logic       [  ENTRIES-1:0] stand_q;
  logic       [  ENTRIES-1:0] shown_now;
  logic       [  ENTRIES-1:0] at_or_after_head;

  // ==========================================================================
  // Invalidation and eviction notices
  // ==========================================================================

  // Notices are compared one cycle after they arrive, so that the snoop
  // pipeline of the miss-handling unit never feeds the far search. A load that
  // performs in the arrival cycle, in E4 or by a claim, has its performed bit
  // set by the compare cycle and is met there like any older load.
  logic       [NUM_INVAL-1:0] inval_valid_q;
  line_addr_t [NUM_INVAL-1:0] inval_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_valid_q <= '0;
    end else begin
      for (int port = 0; port < NUM_INVAL; port++) begin
        inval_valid_q[port] <= mhu_order_inval[port].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < NUM_INVAL; port++) begin
      if (mhu_order_inval[port].valid) begin
        inval_line_q[port] <= mhu_order_inval[port].line;
      end
    end
  end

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
    for (int entry = 0; entry < ENTRIES; entry++) begin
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

      // snoop invalidation or eviction of the previous cycle
      inval_hit[entry] = 1'b0;
      for (int port = 0; port < NUM_INVAL; port++) begin
        inval_hit[entry] |= performed && inval_valid_q[port]
            && (line_a == inval_line_q[port]
                || (lq_order_ctrl[entry].line_b_valid
                    && lq_order_data[entry].line_b == inval_line_q[port]));
      end

      // Older store resolved over it; the second part starts at line offset 0.
      // The resolution is taken before its own kill, because a squashed store
      // meets only younger loads, which are squashed in the same cycle and
      // lose the mark at the pending flops and at the picks.
      overlap_a = line_a == store_line && store_low < load_high && load_low < store_high;
      overlap_b = lq_order_ctrl[entry].line_b_valid
               && lq_order_data[entry].line_b == store_line
               && store_low + 7'(LINE_BYTES) < load_high;
      resolve_hit[entry] = performed && !lq_order_ctrl[entry].claimed
                        && sq_order_resolve.order_valid
                        && sq_older(sq_order_resolve.sq_ptr, lq_order_static[entry].sq_tail) &&
          (overlap_a || overlap_b);
    end
  end

  // ==========================================================================
  // Accesses in flight in this cycle
  // ==========================================================================

  // A load in E4 is marked whatever its outcome, and the mark is kept only if
  // the load performs there. A claim needs no check of its own. One made in
  // the notice cycle has its performed bit set by the compare, and a later one
  // reads a cache that dropped the line before the notice.
  always_comb begin
    inflight_hit = '0;
    e3_hit       = '0;
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      if (pipe_order_update[pipe].valid && pipe_order_update[pipe].replay) begin
        inflight_hit[entry_of(pipe_order_update[pipe].lq_idx)] = 1'b1;
      end
      if (pipe_order_e3_hit[pipe]) begin
        e3_hit[entry_of(pipe_order_e3_idx[pipe])] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Owed replays
  // ==========================================================================

  // A load is marked in the cycle an event meets it and stays marked until it
  // commits or is squashed, so no number of marked loads can lose a replay.
  // A mark on a load that has not performed is kept only while the load is
  // in E3 and dropped in E4 unless the load performs there, since a reissue
  // reads the line again. A mark that has been shown on the port stands
  // even when the load's read then returns no data.
  logic [ENTRIES-1:0] performed_before;
  logic [ENTRIES-1:0] performed_e4;
  logic [ENTRIES-1:0] performed_now;
  logic [ENTRIES-1:0] in_e4;

  always_comb begin
    entry_t idx;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      performed_before[entry] = lq_order_ctrl[entry].valid && lq_order_ctrl[entry].perf;
    end

    performed_e4 = '0;
    in_e4        = '0;
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      // the same conditions that set the entry's performed bit
      idx = entry_of(pipe_order_update[pipe].lq_idx);
      if (pipe_order_update[pipe].valid) begin
        in_e4[idx] = 1'b1;
      end
      if (pipe_order_update[pipe].valid && lq_order_ctrl[idx].valid && !lq_order_ctrl[idx].finish
          && (pipe_order_update[pipe].kind inside {OUT_DONE, OUT_PART})) begin
        performed_e4[idx] = 1'b1;
      end
    end
    performed_now = (performed_before | performed_e4) & ~lq_order_read_empty;
  end

  // Marks of this cycle's kill and commit reach the pick only through the
  // flops, so neither the kill nor the commit count sits in front of the
  // search. The kill is applied to the pending marks here and to the picks
  // in the next cycle.
  assign marked    = ((pending_q | inval_hit | resolve_hit | inflight_hit) & performed_now)
                   | (pending_q & stand_q);
  assign pending_d = (marked | e3_hit | shown_now) & ~lq_order_kill & ~lq_order_commit;
  assign stand_d = (stand_q | shown_now) & ~lq_order_kill & ~lq_order_commit;

  // Whether a load in E4 performs is known only late in the cycle, behind the
  // store queue's forwarding answer. The far search therefore leaves this
  // cycle's E4 loads out and reads only marks settled early, and each E4 load
  // is carried into the next cycle in a slot of its own. The in-flight marks
  // fall on E4 loads only, so they are not read here.
  logic [ENTRIES-1:0] search_marked;

  assign search_marked = (((pending_q | inval_hit | resolve_hit)
                          & performed_before & ~lq_order_sc_empty)
                         | (pending_q & stand_q)) & ~in_e4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      stand_q   <= '0;
    end else begin
      pending_q <= pending_d;
      stand_q   <= stand_d;
    end
  end

  assign order_lq_pending = pending_q;

  // ==========================================================================
  // Replay picks
  // ==========================================================================

  // The load shown in the next cycle is the oldest marked load at least j
  // places behind this cycle's head, where j is the number of loads
  // committed in this cycle and the next, so j is at most 2 * DEC_WIDTH.
  // The places in front of that are read one by one and the rest of the
  // queue is searched once, so no pick depends on either commit count.
  // Loads in E4 past the near places are joined with the far pick in the
  // next cycle.
  localparam int unsigned NEAR = 2 * DEC_WIDTH;
  localparam int unsigned SLOTS = NEAR + 1;
  localparam int unsigned PICKS = DEC_WIDTH + 1;

  function automatic logic [ENTRIES-1:0] prefix_or(logic [ENTRIES-1:0] bits);
    logic [ENTRIES-1:0] spread;
    spread = bits;
    for (int step = 1; step < ENTRIES; step = step * 2) begin
      spread = spread | (spread << step);
    end
    return spread;
  endfunction

  // Oldest member of a set, searching from the head and then wrapping
  function automatic logic [ENTRIES-1:0] oldest_of(logic [ENTRIES-1:0] set,
                                                   logic [ENTRIES-1:0] from_head);
    logic [ENTRIES-1:0] upper;
    logic [ENTRIES-1:0] upper_seen;
    logic [ENTRIES-1:0] all_seen;
    upper      = set & from_head;
    upper_seen = prefix_or(upper);
    all_seen   = prefix_or(set);
    if (upper_seen[ENTRIES-1]) begin
      return upper & ~(upper_seen << 1);
    end
    return set & ~(all_seen << 1);
  endfunction

  function automatic rob_tag_t tag_of(logic [ENTRIES-1:0] onehot,
                                      wd_lq_static_t [ENTRIES-1:0] entries);
    rob_tag_t tag;
    tag = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      tag = tag | (entries[entry].rob_tag & {ROB_TAG_W{onehot[entry]}});
    end
    return tag;
  endfunction

  function automatic entry_t index_of(logic [ENTRIES-1:0] onehot);
    entry_t idx;
    idx = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      idx = idx | (entry_t'(entry) & {ENTRY_W{onehot[entry]}});
    end
    return idx;
  endfunction

  entry_t                      head_idx;
  logic     [     ENTRIES-1:0] far_set;
  logic     [     ENTRIES-1:0] far_onehot;
  logic                        far_found;
  logic     [        NEAR-1:0] near_marked;
  rob_tag_t [        NEAR-1:0] near_tag;
  logic     [NUM_LD_PIPES-1:0] e4_found;
  entry_t   [NUM_LD_PIPES-1:0] e4_idx;

  assign head_idx = lq_order_head[ENTRY_W-1:0];

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_t from_head;
      from_head               = entry_t'(entry) - head_idx;
      at_or_after_head[entry] = entry_t'(entry) >= head_idx;
      far_set[entry]          = search_marked[entry] && 32'(from_head) >= NEAR;
    end
    far_onehot = oldest_of(far_set, at_or_after_head);
    far_found  = |far_set;
    for (int place = 0; place < NEAR; place++) begin
      entry_t idx;
      idx                = head_idx + entry_t'(place);
      near_marked[place] = marked[idx];
      near_tag[place]    = lq_order_static[idx].rob_tag;
    end
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      entry_t from_head;
      e4_idx[pipe] = entry_of(pipe_order_update[pipe].lq_idx);
      from_head = e4_idx[pipe] - head_idx;
      e4_found[pipe] = pipe_order_update[pipe].valid && marked[e4_idx[pipe]]
                    && 32'(from_head) >= NEAR;
    end
  end

  // ==========================================================================
  // Picks of the previous cycle
  // ==========================================================================

  // The load shown in this cycle is carried into the next cycle's picks in a
  // slot of its own. A mark first shown in the cycle its read returns no
  // data is missing from this cycle's searches, and this slot keeps it shown.

  logic                        far_found_q;
  entry_t                      far_idx_q;
  rob_tag_t                    far_tag_q;
  logic     [        NEAR-1:0] near_marked_q;
  rob_tag_t [        NEAR-1:0] near_tag_q;
  entry_t                      head_prev_q;
  logic     [             2:0] commit_prev_q;
  logic     [     ENTRIES-1:0] kill_prev_q;
  logic     [NUM_LD_PIPES-1:0] e4_found_q;
  entry_t   [NUM_LD_PIPES-1:0] e4_idx_q;
  rob_tag_t [NUM_LD_PIPES-1:0] e4_tag_q;
  logic                        keep_valid_q;
  entry_t                      keep_idx_q;
  rob_tag_t                    keep_tag_q;
  entry_t                      shown_idx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      far_found_q   <= 1'b0;
      near_marked_q <= '0;
      head_prev_q   <= '0;
      commit_prev_q <= '0;
      kill_prev_q   <= '0;
      e4_found_q    <= '0;
      keep_valid_q  <= 1'b0;
    end else begin
      far_found_q   <= far_found;
      near_marked_q <= near_marked;
      head_prev_q   <= head_idx;
      commit_prev_q <= lq_order_commit_count;
      kill_prev_q   <= lq_order_kill;
      e4_found_q    <= e4_found;
      keep_valid_q  <= order_core_replay.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (far_found) begin
      far_idx_q <= index_of(far_onehot);
      far_tag_q <= tag_of(far_onehot, lq_order_static);
    end
    for (int place = 0; place < NEAR; place++) begin
      if (near_marked[place]) begin
        near_tag_q[place] <= near_tag[place];
      end
    end
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      if (e4_found[pipe]) begin
        e4_idx_q[pipe] <= e4_idx[pipe];
        e4_tag_q[pipe] <= lq_order_static[e4_idx[pipe]].rob_tag;
      end
    end
    if (order_core_replay.valid) begin
      keep_idx_q <= shown_idx;
      keep_tag_q <= order_core_replay.rob_tag;
    end
  end

  // A pick squashed in the previous cycle is dropped here. The kill takes
  // every load from some place to the tail, so the loads behind a squashed
  // pick are squashed too and nothing else is owed in its place.
  logic     [SLOTS-1:0] slot_live;
  rob_tag_t [SLOTS-1:0] slot_tag;
  entry_t   [SLOTS-1:0] slot_idx;
  logic     [PICKS-1:0] pick_found;
  rob_tag_t [PICKS-1:0] pick_tag;
  entry_t   [PICKS-1:0] pick_idx;

  always_comb begin
    logic   far_seen;
    entry_t far_place;
    entry_t keep_place;
    keep_place = keep_idx_q - head_prev_q;
    for (int place = 0; place < NEAR; place++) begin
      slot_live[place] = near_marked_q[place] && !kill_prev_q[head_prev_q+entry_t'(place)];
      slot_tag[place]  = near_tag_q[place];
      slot_idx[place]  = head_prev_q + entry_t'(place);
      if (keep_valid_q && keep_place == entry_t'(place)) begin
        slot_live[place] = !kill_prev_q[keep_idx_q];
        slot_tag[place]  = keep_tag_q;
      end
    end

    // oldest of the far pick, the E4 slots and the kept load
    far_seen        = far_found_q;
    far_place       = far_idx_q - head_prev_q;
    slot_live[NEAR] = far_found_q && !kill_prev_q[far_idx_q];
    slot_tag[NEAR]  = far_tag_q;
    slot_idx[NEAR]  = far_idx_q;
    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      entry_t place;
      place = e4_idx_q[pipe] - head_prev_q;
      if (e4_found_q[pipe] && (!far_seen || place < far_place)) begin
        far_seen        = 1'b1;
        far_place       = place;
        slot_live[NEAR] = !kill_prev_q[e4_idx_q[pipe]];
        slot_tag[NEAR]  = e4_tag_q[pipe];
        slot_idx[NEAR]  = e4_idx_q[pipe];
      end
    end
    if (keep_valid_q && 32'(keep_place) >= NEAR && (!far_seen || keep_place < far_place)) begin
      slot_live[NEAR] = !kill_prev_q[keep_idx_q];
      slot_tag[NEAR]  = keep_tag_q;
      slot_idx[NEAR]  = keep_idx_q;
    end

    for (int pick = 0; pick < PICKS; pick++) begin
      logic [3:0] first;
      first            = {1'b0, commit_prev_q} + 4'(pick);
      pick_found[pick] = 1'b0;
      pick_tag[pick]   = '0;
      pick_idx[pick]   = '0;
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (slot_live[slot] && 4'(slot) >= first) begin
          pick_found[pick] = 1'b1;
          pick_tag[pick]   = slot_tag[slot];
          pick_idx[pick]   = slot_idx[slot];
        end
      end
    end
  end

  // ==========================================================================
  // Replay port
  // ==========================================================================

  logic [2:0] shown;

  // The commit count of this cycle only selects among the picks, so a load
  // committed now is never shown and the one behind it is.
  assign shown = (lq_order_commit_count > 3'(DEC_WIDTH)) ? 3'(DEC_WIDTH) : lq_order_commit_count;

  always_comb begin
    order_core_replay         = '0;
    order_core_replay.valid   = pick_found[shown];
    order_core_replay.rob_tag = pick_tag[shown];
    shown_idx                 = pick_idx[shown];
  end

  always_comb begin
    shown_now = '0;
    if (order_core_replay.valid) begin
      shown_now[shown_idx] = 1'b1;
    end
  end

endmodule
