// ============================================================================
// wd_sq_checker.sv  Store-queue pointer, handshake and order assertions
// ============================================================================
// bind wd_sq wd_sq_checker #(.ENTRIES(ENTRIES)) u_checker (.*, .cmpl_stage2_q(u_complete.cmpl_stage2_q),
//   .cmpl_keep(u_complete.cmpl_keep), .atom_done_drop(u_complete.atom_done_drop),
//   .fence_done_q(u_complete.fence_done_q));

module wd_sq_checker
  import wd_pkg::*;
  import wd_sq_pkg::*;
#(
    parameter int unsigned ENTRIES = SQ_ENTRIES
) (
    // A checker reads only the fields its properties need
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    input logic                        core_sq_dec_fire_d,
    input logic                        sq_top_dec_ready_d,
    input wd_st_issue_t                core_sq_st_issue,
    input logic                        sq_core_st_issue_ready,
    input wd_st_done_t                 sq_core_st_done,
    input wd_learn_t                   sq_rvt_learn,
    input wd_dtlb_req_t                sq_dtlb_req,
    input wd_dtlb_rsp_t                dtlb_sq_rsp,
    input wd_st_resolve_t              sq_all_resolve,
    input logic           [       1:0] sq_eau_to_cb,
    input logic           [SQ_IDX_W:0] sq_eau_inflight,
    input wd_amo_req_t                 sq_dc_amo_req,
    input logic                        dc_sq_amo_ready,
    input wd_amo_rsp_t                 dc_sq_amo_rsp,
    input wd_mshr_wake_t               mhu_sq_wake,
    input wd_nc_req_t                  sq_mhu_nc_req,
    input logic                        mhu_sq_nc_ready,
    input wd_start_req_t               sq_core_start_req,
    input wd_kill_t                    rvt_sq_kill,
    input wd_commit_t                  core_sq_commit,

    // Internal state
    input sq_ptr_t                         head_q,
    input sq_ptr_t                         cmt_q,
    input sq_ptr_t                         tail_q,
    input logic            [   SQ_IDX_W:0] occupancy,
    input logic            [   SQ_IDX_W:0] committed_count,
    input logic            [   SQ_IDX_W:0] group_count,
    input logic            [  ENTRIES-1:0] live,
    input logic            [  ENTRIES-1:0] keep,
    input wd_sq_pipe_res_t                 res_e3,
    input logic                            res_kill,
    input wd_sq_done_t                     atom_done,
    input logic                            atom_done_accept,
    input logic                            atom_done_kill,
    input logic                            atom_done_drop,
    input wd_sq_cmpl_t                     cmpl_stage2_q,
    input logic                            cmpl_keep,
    input wd_sq_entry_t                    entry_q         [ENTRIES],
    input wd_sq_move_t                     move_q,
    input logic                            merge_accept,
    input logic                            cb_empty,
    input logic                            fence_done_q,
    input logic                            kill_any,
    input logic                            alloc_fire,
    input logic            [DEC_WIDTH-1:0] slot_is_sq,
    input sq_ptr_t         [DEC_WIDTH-1:0] slot_ptr
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam sq_count_t ENTRY_COUNT = sq_count_t'(ENTRIES);

  sq_idx_t head_idx;
  sq_idx_t cmt_idx;

  assign head_idx = head_q[SQ_IDX_W-1:0];
  assign cmt_idx  = cmt_q[SQ_IDX_W-1:0];

  // ==========================================================================
  // Reset
  // ==========================================================================

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      a_ready_low_in_reset : assert (!sq_top_dec_ready_d && !sq_core_st_issue_ready);
    end
  end

  // ==========================================================================
  // Pointers
  // ==========================================================================

  a_index_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (head_idx < SQ_IDX_W'(ENTRIES)) && (cmt_idx < SQ_IDX_W'(ENTRIES))
    && (tail_q[SQ_IDX_W-1:0] < SQ_IDX_W'(ENTRIES)));

  a_occupancy_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy <= (SQ_IDX_W + 1)'(ENTRIES));

  a_commit_within_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) committed_count <= occupancy);

  a_inflight_is_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_eau_inflight == occupancy);

  a_group_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    core_sq_dec_fire_d |-> (group_count <= (SQ_IDX_W + 1)'(ENTRIES) - occupancy));

  a_flush_drops_uncommitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvt_sq_kill.flush |=> (tail_q == cmt_q));

  a_one_free_a_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_eau_to_cb <= 2'd1);

  a_free_moves_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sq_eau_to_cb != 2'd0) |=> (head_q != $past(
      head_q
  )));

  // Only committed entries leave the head
  a_free_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sq_eau_to_cb != 2'd0) |-> (committed_count != '0));

  // ==========================================================================
  // Kill survivors
  // ==========================================================================

  // The design finds survivors from the registered commit pointer and per-index
  // range checks. Check them against the plain form, which counts survivors
  // from the head after this cycle's commits.
  sq_ptr_t               survivor_end;
  logic    [ SQ_IDX_W:0] survivor_count;
  logic    [ENTRIES-1:0] live_expected;
  logic    [ENTRIES-1:0] keep_expected;

  always_comb begin
    if (rvt_sq_kill.flush) begin
      survivor_end = sq_ptr_add(cmt_q, (SQ_IDX_W + 1)'(core_sq_commit.st_count), ENTRY_COUNT);
    end else begin
      survivor_end = rvt_sq_kill.tails.sq;
    end
    survivor_count = sq_ptr_diff(survivor_end, head_q, ENTRY_COUNT);
  end

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      logic [SQ_IDX_W:0] offset;
      offset               = {1'b0, sq_idx_offset(SQ_IDX_W'(entry), head_idx, ENTRY_COUNT)};
      live_expected[entry] = offset < occupancy;
      keep_expected[entry] = live_expected[entry] & (~kill_any | (offset < survivor_count));
    end
  end

  a_live_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live == live_expected);

  a_kill_survivors :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keep == keep_expected);

  a_commit_count_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (SQ_IDX_W + 1)'(core_sq_commit.st_count) <= occupancy - committed_count);

  a_recover_tail_in_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rvt_sq_kill.recover && !rvt_sq_kill.flush) |-> (sq_ptr_diff(
      rvt_sq_kill.tails.sq, head_q, ENTRY_COUNT
  ) <= occupancy));

  a_res_kill_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    live[res_e3.idx] |-> (res_kill == !keep[res_e3.idx]));

  // The completion keep comes from bits found a cycle ahead, and the
  // sequencer's completion drop likewise. Each must equal the direct compare.
  a_cmpl_keep_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmpl_keep == keep[cmpl_stage2_q.idx]);

  a_atom_drop_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    atom_done_accept |-> (atom_done_drop == atom_done_kill));

  // ==========================================================================
  // Commit and completion
  // ==========================================================================

  // Completions given since each entry was allocated
  logic [ENTRIES-1:0] reported_q;
  logic               commit_unreported;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (sq_core_st_done.valid && (sq_core_st_done.sq_idx == SQ_IDX_W'(entry))) begin
          reported_q[entry] <= 1'b1;
        end
        for (int slot = 0; slot < DEC_WIDTH; slot++) begin
          if (alloc_fire && slot_is_sq[slot] && (slot_ptr[slot][SQ_IDX_W-1:0] == SQ_IDX_W'(entry))) begin
            reported_q[entry] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    commit_unreported = 1'b0;
    for (int count = 0; count < DEC_WIDTH; count++) begin
      // Only the index of the pointer names the entry
      /* verilator lint_off UNUSEDSIGNAL */
      sq_ptr_t ptr;
      /* verilator lint_on UNUSEDSIGNAL */
      ptr = sq_ptr_add(cmt_q, (SQ_IDX_W + 1)'(count), ENTRY_COUNT);
      if ((count < int'(core_sq_commit.st_count)) && !reported_q[ptr[SQ_IDX_W-1:0]]) begin
        commit_unreported = 1'b1;
      end
    end
  end

  // The core commits a store-queue uop only after its completion
  a_commit_done_entries :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !commit_unreported);

  // A fence completes only at the head, with no older store left outside a cache
  a_fence_done_at_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_core_st_done.valid && (entry_q[sq_core_st_done.sq_idx].kind == SQ_FENCE)
      |-> (sq_core_st_done.sq_idx == head_q[SQ_IDX_W-1:0]) && cb_empty && (committed_count == '0));

  a_fence_barrier :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((sq_eau_to_cb != 2'd0) && (entry_q[head_idx].kind == SQ_FENCE)) |-> cb_empty);

  a_done_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_core_st_done.valid |-> live[sq_core_st_done.sq_idx] && !reported_q[sq_core_st_done.sq_idx]);

  // The load queue shows a replay two cycles after a resolve pulse, so a
  // completion never follows the pulse of its own entry more closely
  logic    resolve_last_valid_q;
  sq_idx_t resolve_last_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_last_valid_q <= 1'b0;
      resolve_last_idx_q   <= '0;
    end else begin
      resolve_last_valid_q <= sq_all_resolve.valid;
      resolve_last_idx_q   <= sq_all_resolve.sq_idx;
    end
  end

  a_done_after_resolve :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_core_st_done.valid
      |-> !(sq_all_resolve.valid && (sq_all_resolve.sq_idx == sq_core_st_done.sq_idx))
          && !(resolve_last_valid_q && (resolve_last_idx_q == sq_core_st_done.sq_idx)));

  a_learn_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_rvt_learn.valid |-> sq_core_st_done.valid && sq_core_st_done.has_data
                           && (sq_rvt_learn.rob_tag == sq_core_st_done.rob_tag));

  a_fault_without_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sq_core_st_done.valid && sq_core_st_done.exc)
      |-> !sq_core_st_done.has_data && (sq_core_st_done.data == '0));

  a_resolve_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_all_resolve.valid |-> live[sq_all_resolve.sq_idx]
                             && (sq_all_resolve.bytes != '0) && (sq_all_resolve.bytes <= 4'd8));

  // The ordering copy differs from the valid only by this cycle's kill
  a_resolve_order_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_all_resolve.valid == (sq_all_resolve.order_valid && !res_kill));

  a_resolve_stays_in_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_all_resolve.valid |-> ({1'b0, sq_all_resolve.paddr[LINE_OFF_W-1:0]}
                               + {3'b0, sq_all_resolve.bytes} <= 7'd64));

  // ==========================================================================
  // Issue and translation
  // ==========================================================================

  a_issue_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (core_sq_st_issue.valid && sq_core_st_issue_ready && !kill_any)
      |-> live[core_sq_st_issue.sq_idx]);

  // Each entry is issued once; retries come from the queue itself
  a_issue_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (core_sq_st_issue.valid && sq_core_st_issue_ready && !kill_any)
      |-> !entry_q[core_sq_st_issue.sq_idx].done && (entry_q[core_sq_st_issue.sq_idx].pa_valid == '0)
          && !entry_q[core_sq_st_issue.sq_idx].tlb_wait && !entry_q[core_sq_st_issue.sq_idx].retry);

  a_dtlb_answers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_dtlb_req.valid |=> dtlb_sq_rsp.valid);

  // ==========================================================================
  // Oldest-uop requests
  // ==========================================================================

  // An atomic reaches the data cache only with no older store in either queue
  a_amo_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_dc_amo_req.valid |-> cb_empty && (committed_count == '0) && (occupancy != '0)
                            && !move_q.valid
                            && ((entry_q[head_idx].kind == SQ_AMO) || (entry_q[head_idx].kind == SQ_LR)
                                || (entry_q[head_idx].kind == SQ_SC)));

  a_nc_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_mhu_nc_req.valid |-> cb_empty && (committed_count == '0) && !move_q.valid
                            && (entry_q[head_idx].kind == SQ_STORE) && entry_q[head_idx].nc);

  a_start_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_core_start_req.valid |-> core_sq_commit.oldest_valid
                                && (sq_core_start_req.rob_tag == entry_q[head_idx].rob_tag));

  // Only the oldest uncommitted uop asks to start, so no recovery squashes it
  // while its request is up, and the port drops the request for a flush only
  a_start_survives_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sq_core_start_req.valid |-> keep[atom_done.idx]
                                && (entry_q[atom_done.idx].rob_tag == sq_core_start_req.rob_tag));

  a_amo_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sq_dc_amo_req.valid && !dc_sq_amo_ready) |=> sq_dc_amo_req.valid && $stable(
      sq_dc_amo_req
  ));

  a_nc_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (sq_mhu_nc_req.valid && !mhu_sq_nc_ready) |=> sq_mhu_nc_req.valid && $stable(
      sq_mhu_nc_req
  ));

  // MSHR the sequenced atomic waits on, from the data cache's miss answer.
  // The MSHR refuses new misses once its fill has ended, so only a wake from
  // the answer's cycle on belongs to the fill the atomic joined.
  logic      amo_miss;
  logic      amo_wait;
  mshr_idx_t amo_wait_mshr;
  logic      amo_wake;
  logic      amo_failed;
  logic      amo_wait_q;
  mshr_idx_t amo_wait_mshr_q;
  logic      amo_failed_q;

  assign amo_miss      = dc_sq_amo_rsp.valid && !dc_sq_amo_rsp.done && dc_sq_amo_rsp.miss_accepted;
  assign amo_wait      = amo_miss || amo_wait_q;
  assign amo_wait_mshr = amo_miss ? dc_sq_amo_rsp.mshr : amo_wait_mshr_q;
  assign amo_wake      = amo_wait && mhu_sq_wake.valid && (mhu_sq_wake.mshr == amo_wait_mshr);
  assign amo_failed    = amo_failed_q || (amo_wake && mhu_sq_wake.error);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amo_wait_q      <= 1'b0;
      amo_wait_mshr_q <= '0;
      amo_failed_q    <= 1'b0;
    end else begin
      amo_wait_q      <= amo_wait && !amo_wake && !atom_done_accept && !sq_core_start_req.valid;
      amo_wait_mshr_q <= amo_wait_mshr;
      amo_failed_q    <= amo_failed && !atom_done_accept && !sq_core_start_req.valid;
    end
  end

  // An atomic whose fill returns an L2 error completes with an access fault
  a_amo_error_faults :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    atom_done_accept && !atom_done_drop && amo_failed |-> atom_done.exc);

  // The sequencer's completion waits only for the stores already in the store
  // pipe, because its valid stops issues and retries. A split store issued in
  // the cycle before keeps the port busy for the fifth cycle at the latest.
  localparam int unsigned AtomDoneWaitMax = 5;

  int unsigned atom_done_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atom_done_wait_q <= 0;
    end else if (atom_done.valid && !atom_done_accept) begin
      atom_done_wait_q <= atom_done_wait_q + 1;
    end else begin
      atom_done_wait_q <= 0;
    end
  end

  a_atom_done_leaves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    atom_done.valid && (atom_done_wait_q == AtomDoneWaitMax) |-> atom_done_accept);

  // ==========================================================================
  // Head to commit buffer
  // ==========================================================================

  a_move_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    move_q.valid |-> (move_q.idx == head_idx) && (committed_count != '0)
                     && (entry_q[move_q.idx].kind == SQ_STORE) && !entry_q[move_q.idx].nc
                     && entry_q[move_q.idx].done && !entry_q[move_q.idx].fault);

  a_move_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (move_q.valid && !merge_accept) |=> move_q.valid && $stable(
      move_q
  ));

  a_move_has_bytes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    move_q.valid |-> (move_q.merge.mask != '0));

endmodule
