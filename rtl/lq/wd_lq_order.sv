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

    output wd_replay_t order_core_replay
);

  logic [LQ_ENTRIES-1:0] inval_hit;
  logic [LQ_ENTRIES-1:0] resolve_hit;
  logic [LQ_ENTRIES-1:0] inflight_hit;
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
  always_comb begin
    inflight_hit = '0;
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
      if (pipe_order_update[pipe].valid && pipe_order_update[pipe].replay
          && (pipe_order_update[pipe].kind == OUT_DONE
              || pipe_order_update[pipe].kind == OUT_PART)) begin
        inflight_hit[pipe_order_update[pipe].lq_idx] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Pending replays, oldest first
  // ==========================================================================

  logic    pick_found;
  lq_idx_t pick_idx;

  always_comb begin
    for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
      at_or_after_head[entry] = LQ_IDX_W'(entry) >= lq_order_head[LQ_IDX_W-1:0];
    end
  end

  always_comb begin
    logic [LQ_ENTRIES-1:0] upper;
    logic [LQ_ENTRIES-1:0] candidates;
    upper      = pending_q & at_or_after_head;
    candidates = (|upper) ? upper : pending_q;
    pick_found = 1'b0;
    pick_idx   = '0;
    for (int entry = LQ_ENTRIES - 1; entry >= 0; entry--) begin
      if (candidates[entry]) begin
        pick_found = 1'b1;
        pick_idx   = LQ_IDX_W'(entry);
      end
    end
  end

  always_comb begin
    pending_clear = '0;
    if (pick_found) begin
      pending_clear[pick_idx] = 1'b1;
    end
    for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
      pending_d[entry] = (pending_q[entry] && !pending_clear[entry])
                      || inval_hit[entry] || resolve_hit[entry] || inflight_hit[entry];
      if (lq_order_kill[entry] || lq_order_commit[entry]) begin
        pending_d[entry] = 1'b0;
      end
    end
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

  logic    replay_valid_q;
  lq_idx_t replay_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_valid_q <= 1'b0;
    end else begin
      replay_valid_q <= pick_found && !lq_order_kill[pick_idx] && !lq_order_commit[pick_idx];
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_found) begin
      replay_idx_q <= pick_idx;
    end
  end

  // A replay is withdrawn when its load commits or is squashed in this cycle
  always_comb begin
    order_core_replay = '0;
    order_core_replay.valid   = replay_valid_q && lq_order_ctrl[replay_idx_q].valid
                             && !lq_order_kill[replay_idx_q] && !lq_order_commit[replay_idx_q];
    order_core_replay.rob_tag = lq_order_static[replay_idx_q].rob_tag;
  end

endmodule
