// ============================================================================
// wd_lq_checker.sv  Load-queue pointer, result and handshake assertions
// ============================================================================
// bind wd_lq wd_lq_checker u_checker (.*, .result_raw(u_result.result_raw), .result_kill(u_result.result_kill));

// Entry and port structs are read field by field
/* verilator lint_off UNUSEDSIGNAL */
// The reset is both the disable condition and a sampled input of the reset checks
/* verilator lint_off SYNCASYNCNET */
module wd_lq_checker
  import wd_pkg::*;
  import wd_lq_pkg::*;
#(
    parameter int unsigned ENTRIES = LQ_ENTRIES
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic                                             active_q,
    input lq_ptr_t                                          head_q,
    input lq_ptr_t                                          tail_q,
    input wd_kill_t                                         rvt_lq_kill,
    input wd_recover_t                                      core_lq_recover,
    input logic                                             core_lq_flush_valid,
    input wd_result_t       [              NUM_RESULTS-1:0] result_raw,
    input logic             [              NUM_RESULTS-1:0] result_kill,
    input lq_ptr_t                                          occupancy,
    input logic             [                          2:0] group_loads,
    input logic                                             alloc_fire,
    input logic                                             kill_any,
    input logic             [                  ENTRIES-1:0] kill_mask,
    input logic             [                  ENTRIES-1:0] commit_mask,
    input wd_lq_ctrl_t      [                  ENTRIES-1:0] entry_ctrl_q,
    input wd_lq_static_t    [                  ENTRIES-1:0] entry_static_q,
    input logic             [             NUM_LD_PIPES-1:0] issue_fire,
    input wd_ld_issue_t     [             NUM_LD_PIPES-1:0] core_lq_ld_issue,
    input logic             [             NUM_LD_PIPES-1:0] lq_core_ld_issue_ready,
    input logic                                             lq_top_dec_ready_d,
    input logic                                             lq_eau_dc_ready,
    input wd_early_dc_req_t                                 eau_lq_dc_req,
    input wd_claim_ld_t     [                DEC_WIDTH-1:0] eau_lq_claim_d4,
    input wd_commit_t                                       core_lq_commit,
    input wd_result_t       [              NUM_RESULTS-1:0] lq_core_result,
    input wd_learn_t        [              NUM_RESULTS-1:0] lq_rvt_learn,
    input wd_replay_t                                       lq_core_replay,
    input wd_start_req_t                                    lq_core_start_req,
    input logic                                             core_lq_start_grant,
    input logic                                             sq_lq_drained,
    input wd_nc_req_t                                       lq_mhu_nc_req,
    input logic                                             mhu_lq_nc_ready,
    input wd_nc_rsp_t                                       mhu_lq_nc_rsp,
    input logic                                             nc_waiting,
    input lq_idx_t                                          nc_idx,
    input wd_cache_rd_req_t [             NUM_SC_PORTS-1:0] lq_sc_rd_req,
    input logic             [             NUM_SC_PORTS-1:0] lq_eau_sc_busy,
    input logic             [             NUM_LD_PIPES-1:0] pipe_e3_hit,
    input lq_idx_t          [             NUM_LD_PIPES-1:0] pipe_e3_idx,
    input logic             [             NUM_LD_PIPES-1:0] pipe_dropped,
    input lq_idx_t          [NUM_LD_PIPES+NUM_SC_PORTS-1:0] lq_mhu_miss_idx,
    input wd_lq_update_t    [             NUM_LD_PIPES-1:0] pipe_update,
    input wd_cache_rd_rsp_t [             NUM_LD_PIPES-1:0] dc_lq_rsp_e4,
    input wd_cache_rd_rsp_t [             NUM_SC_PORTS-1:0] sc_lq_rd_rsp,
    input logic             [                  ENTRIES-1:0] replay_pending,
    input wd_lq_data_t      [                  ENTRIES-1:0] entry_data_q,
    input wd_line_inval_t   [                NUM_INVAL-1:0] mhu_lq_inval
);


  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  typedef logic [ENTRY_W-1:0] entry_t;

  function automatic entry_t entry_of(lq_idx_t idx);
    return idx[ENTRY_W-1:0];
  endfunction

  // ==========================================================================
  // Derived views
  // ==========================================================================

  logic [ENTRIES-1:0] in_range;
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0] entry_done;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_t from_head;
      from_head          = entry_t'(entry) - head_q[ENTRY_W-1:0];
      in_range[entry]    = lq_ptr_t'(from_head) < occupancy;
      entry_valid[entry] = entry_ctrl_q[entry].valid;
      entry_done[entry]  = entry_ctrl_q[entry].valid && entry_ctrl_q[entry].state == ST_DONE;
    end
  end

  // Squash range counted back from the tail
  logic [ENTRIES-1:0] kill_expected;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_t from_tail;
      from_tail = entry_t'(entry) - rvt_lq_kill.tails.lq[ENTRY_W-1:0];
      if (rvt_lq_kill.flush) begin
        kill_expected[entry] = !commit_mask[entry];
      end else if (rvt_lq_kill.recover) begin
        kill_expected[entry] = lq_ptr_t'(from_tail) < lq_ptr_t'(tail_q - rvt_lq_kill.tails.lq);
      end else begin
        kill_expected[entry] = 1'b0;
      end
    end
  end

  // A replay names a live load that is performed or was shown before. It may
  // name one squashed in this cycle, which the core ignores.
  logic [ENTRIES-1:0] replay_match;
  logic [ENTRIES-1:0] shown_before_q;

  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      replay_match[entry] = entry_valid[entry] && !commit_mask[entry]
                         && (entry_ctrl_q[entry].perf || shown_before_q[entry])
                         && entry_static_q[entry].rob_tag == lq_core_replay.rob_tag;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_before_q <= '0;
    end else begin
      shown_before_q <= (shown_before_q | (replay_match & {ENTRIES{lq_core_replay.valid}}))
                      & ~commit_mask & ~kill_mask;
    end
  end

  // A load owes its replay once its mark has lasted a whole cycle uncommitted.
  // A load met by an invalidation or eviction notice of cycle c may still
  // commit in c+2 with its data, so a mark that first shows in the cycle the
  // notice meets the load starts its count a cycle later.
  logic [ENTRIES-1:0] owed_q;
  logic [ENTRIES-1:0] owed;
  logic [ENTRIES-1:0] owed_older_than_shown;
  logic [ENTRIES-1:0] pending_q;
  logic [ENTRIES-1:0] notice_meets;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q    <= '0;
      pending_q <= '0;
    end else begin
      owed_q    <= replay_pending & ~commit_mask & ~kill_mask & ~(notice_meets & ~pending_q);
      pending_q <= replay_pending & ~commit_mask & ~kill_mask;
    end
  end

  assign owed = owed_q & replay_pending;

  always_comb begin
    entry_t shown_from_head;
    shown_from_head = '1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (replay_match[entry]) begin
        shown_from_head = entry_t'(entry) - head_q[ENTRY_W-1:0];
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_t from_head;
      from_head = entry_t'(entry) - head_q[ENTRY_W-1:0];
      owed_older_than_shown[entry] = owed[entry] && !commit_mask[entry]
                                  && from_head < shown_from_head;
    end
  end

  // one result per allocated load
  logic [ENTRIES-1:0] returned_q;
  logic [ENTRIES-1:0] returned_d;

  always_comb begin
    returned_d = returned_q;
    for (int port = 0; port < NUM_RESULTS; port++) begin
      if (lq_core_result[port].valid) begin
        returned_d[entry_of(lq_core_result[port].lq_idx)] = 1'b1;
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!entry_valid[entry] || kill_mask[entry] || commit_mask[entry]) begin
        returned_d[entry] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q <= '0;
    end else begin
      returned_q <= returned_d;
    end
  end

  // virtual address of each claimed load
  xlen_t [ENTRIES-1:0] claim_vaddr_q;

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      if (eau_lq_claim_d4[slot].valid) begin
        claim_vaddr_q[entry_of(eau_lq_claim_d4[slot].lq_idx)] <= eau_lq_claim_d4[slot].vaddr;
      end
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  ready_low_until_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !active_q |-> !lq_top_dec_ready_d && lq_core_ld_issue_ready == '0 && !lq_eau_dc_ready);

  ready_low_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !lq_top_dec_ready_d && lq_core_ld_issue_ready == '0 && !lq_eau_dc_ready);

  // ==========================================================================
  // Pointers and allocation
  // ==========================================================================

  occupancy_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occupancy <= lq_ptr_t'(ENTRIES));

  valid_matches_pointers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_valid == in_range);

  commit_within_occupancy :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lq_ptr_t'(core_lq_commit.ld_count) <= occupancy);

  commit_only_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (commit_mask & ~entry_done) == '0);

  // A load can complete and commit in one cycle, so its result may leave in
  // the commit cycle but never after it
  logic [ENTRIES-1:0] result_now;

  always_comb begin
    result_now = '0;
    for (int port = 0; port < NUM_RESULTS; port++) begin
      if (lq_core_result[port].valid) begin
        result_now[entry_of(lq_core_result[port].lq_idx)] = 1'b1;
      end
    end
  end

  commit_only_returned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (commit_mask & ~(returned_q | result_now)) == '0);

  alloc_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_fire |-> {1'b0, occupancy} + 8'(group_loads) <= 8'(ENTRIES));

  // verilog_format: off
  kill_covers_squashed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((kill_mask ^ kill_expected) & entry_valid) == '0);

  recover_tail_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    kill_any |=> occupancy <= $past(occupancy));
  // verilog_format: on

  // ==========================================================================
  // Issue and claims
  // ==========================================================================

  for (genvar pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin : g_issue
    entry_t issue_entry;

    assign issue_entry = entry_of(core_lq_ld_issue[pipe].lq_idx);

    issue_waiting_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_fire[pipe] && !kill_mask[issue_entry]
      |-> entry_ctrl_q[issue_entry].valid && entry_ctrl_q[issue_entry].state == ST_ISSUE);
  end

  for (genvar slot = 0; slot < DEC_WIDTH; slot++) begin : g_claim
    entry_t claim_entry;

    assign claim_entry = entry_of(eau_lq_claim_d4[slot].lq_idx);

    claim_waiting_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      eau_lq_claim_d4[slot].valid
      |-> entry_ctrl_q[claim_entry].valid && entry_ctrl_q[claim_entry].state == ST_ISSUE);
  end

  entry_t early_entry;

  assign early_entry = entry_of(eau_lq_dc_req.lq_idx);

  early_dc_claimed_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    eau_lq_dc_req.valid && lq_eau_dc_ready && !kill_mask[early_entry]
    |-> entry_ctrl_q[early_entry].claimed && entry_ctrl_q[early_entry].state == ST_EARLY);

  // ==========================================================================
  // Results, learning and replay
  // ==========================================================================

  for (genvar port = 0; port < NUM_RESULTS; port++) begin : g_result
    entry_t result_entry;

    assign result_entry = entry_of(lq_core_result[port].lq_idx);

    result_live_load :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lq_core_result[port].valid
      |-> !kill_mask[result_entry]
          && entry_ctrl_q[result_entry].valid
          && entry_static_q[result_entry].rob_tag == lq_core_result[port].rob_tag);

    result_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lq_core_result[port].valid |-> !returned_q[result_entry]);

    learn_follows_result :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lq_rvt_learn[port].valid
      |-> lq_core_result[port].valid && !lq_core_result[port].exc
          && lq_rvt_learn[port].value == lq_core_result[port].data
          && lq_rvt_learn[port].rd != '0);
  end

  // Each result kill, selected from bits found a cycle ahead, must equal the
  // direct compare of the result's place from the head with this cycle's
  // restored tail or, in a flush, with the loads committed in the cycle.
  logic [NUM_RESULTS-1:0] result_kill_direct;

  always_comb begin
    for (int port = 0; port < NUM_RESULTS; port++) begin
      entry_t  from_head;
      lq_ptr_t place;
      from_head = entry_of(result_raw[port].lq_idx) - head_q[ENTRY_W-1:0];
      place = lq_ptr_t'(from_head);
      if (rvt_lq_kill.flush) begin
        result_kill_direct[port] = place >= lq_ptr_t'(core_lq_commit.ld_count);
      end else if (rvt_lq_kill.recover) begin
        result_kill_direct[port] = place >= lq_ptr_t'(rvt_lq_kill.tails.lq - head_q);
      end else begin
        result_kill_direct[port] = 1'b0;
      end
    end
  end

  for (genvar port = 0; port < NUM_RESULTS; port++) begin : g_result_kill
    result_kill_matches_direct :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_raw[port].valid |-> result_kill[port] == result_kill_direct[port]);
  end

  kill_sources_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rvt_lq_kill.flush == core_lq_flush_valid
    && rvt_lq_kill.recover == (core_lq_recover.valid && !core_lq_flush_valid));

  recover_names_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rvt_lq_kill.recover |-> core_lq_recover.ckpt_id < CKPT_W'(NUM_CKPTS));

  for (genvar first = 0; first < NUM_RESULTS; first++) begin : g_pair
    for (genvar second = first + 1; second < NUM_RESULTS; second++) begin : g_other
      result_ports_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        lq_core_result[first].valid && lq_core_result[second].valid
        |-> lq_core_result[first].lq_idx != lq_core_result[second].lq_idx);
    end
  end

  replay_performed_load :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lq_core_replay.valid |-> |replay_match);

  // The core never commits a load that owes a replay
  no_commit_while_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (commit_mask & owed) == '0);

  // Every owed replay is shown, oldest first
  owed_replay_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    |(owed & ~commit_mask) |-> lq_core_replay.valid && owed_older_than_shown == '0);

  // A shown load stays shown until it is squashed, unless an older load is
  // shown in its place
  logic [ENTRIES-1:0] shown_prev_q;
  logic [ENTRIES-1:0] shown_withdrawn;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_prev_q <= '0;
    end else begin
      shown_prev_q <= replay_match & {ENTRIES{lq_core_replay.valid}} & ~kill_mask;
    end
  end

  always_comb begin
    entry_t shown_place;
    shown_place = '1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (lq_core_replay.valid && replay_match[entry]) begin
        shown_place = entry_t'(entry) - head_q[ENTRY_W-1:0];
      end
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      entry_t place;
      place = entry_t'(entry) - head_q[ENTRY_W-1:0];
      shown_withdrawn[entry] = shown_prev_q[entry] && entry_valid[entry] && !kill_mask[entry]
                            && !commit_mask[entry]
                            && (!lq_core_replay.valid || shown_place > place);
    end
  end

  replay_stays_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shown_withdrawn == '0);

  // Every older store is written before a non-cacheable load starts
  nc_start_after_stores :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lq_core_start_req.valid |-> sq_lq_drained);

  commit_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_lq_commit.ld_count <= 3'(DEC_WIDTH));

  for (genvar pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin : g_e3_hit
    entry_t e3_entry;

    assign e3_entry = entry_of(pipe_e3_idx[pipe]);

    e3_hit_live_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_e3_hit[pipe] |-> entry_valid[e3_entry]);
  end

  // A read answered in E4 for a load squashed in E3 names a freed entry
  for (genvar pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin : g_dropped
    entry_t dropped_entry;

    assign dropped_entry = entry_of(pipe_update[pipe].lq_idx);

    dropped_entry_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pipe_dropped[pipe] |-> !entry_valid[dropped_entry]);

    cover_dropped_read :
    cover property (@(posedge clk_i) disable iff (!rst_ni) pipe_dropped[pipe]);
  end

  // A miss index without a cache response on its port is zero
  for (genvar pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin : g_miss_idx_dc
    miss_idx_zero_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !dc_lq_rsp_e4[pipe].valid |-> lq_mhu_miss_idx[pipe] == '0);
  end

  for (genvar port = 0; port < NUM_SC_PORTS; port++) begin : g_miss_idx_sc
    miss_idx_zero_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !sc_lq_rd_rsp[port].valid |-> lq_mhu_miss_idx[NUM_LD_PIPES+port] == '0);
  end

  // A claimed load that faults late (L2 error on its fill) reports its
  // virtual address, never the physical one.
  for (genvar port = NUM_SC_PORTS; port < NUM_RESULTS; port++) begin : g_claim_tval
    entry_t result_entry;

    assign result_entry = entry_of(lq_core_result[port].lq_idx);

    claimed_fault_tval :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lq_core_result[port].valid && lq_core_result[port].exc && entry_ctrl_q[result_entry].claimed
      |-> lq_core_result[port].tval == claim_vaddr_q[result_entry]);
  end

  // ==========================================================================
  // Start and non-cacheable handshakes
  // ==========================================================================

  // verilog_format: off
  for (genvar port = 0; port < NUM_SC_PORTS; port++) begin : g_sc_port
    sc_read_announced :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lq_sc_rd_req[port].valid |-> $past(lq_eau_sc_busy[port]));
  end

  start_held_until_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lq_core_start_req.valid && !core_lq_start_grant
    |=> (lq_core_start_req.valid && $stable(lq_core_start_req.rob_tag)) || kill_any);

  start_only_when_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(lq_core_start_req.valid)
    |-> $past(core_lq_commit.oldest_valid)
        && $past(core_lq_commit.oldest_tag) == lq_core_start_req.rob_tag);

  // Only the oldest uncommitted uop asks to start, so no recovery squashes it
  // while its request is up, and the port drops the request for a flush only
  start_survives_kill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lq_core_start_req.valid
    |-> entry_ctrl_q[entry_of(nc_idx)].valid && entry_ctrl_q[entry_of(nc_idx)].state == ST_NC
        && !kill_mask[entry_of(nc_idx)]);

  // A granted load stays the oldest uncommitted uop until its response, so a
  // kill of its entry in that time comes from a flush. The finish relies on it.
  logic granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= 1'b0;
    end else if (lq_core_start_req.valid && core_lq_start_grant) begin
      granted_q <= 1'b1;
    end else if (kill_mask[entry_of(nc_idx)] || (mhu_lq_nc_rsp.valid && mhu_lq_nc_rsp.to_lq)) begin
      granted_q <= 1'b0;
    end
  end

  granted_killed_by_flush_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    granted_q && kill_mask[entry_of(nc_idx)] |-> rvt_lq_kill.flush);

  nc_held_until_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lq_mhu_nc_req.valid && !mhu_lq_nc_ready
    |=> lq_mhu_nc_req.valid && $stable(lq_mhu_nc_req.paddr));
  // verilog_format: on

  nc_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mhu_lq_nc_rsp.valid && mhu_lq_nc_rsp.to_lq |-> nc_waiting);

  nc_single_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lq_mhu_nc_req.valid |-> !lq_core_start_req.valid);

  // ==========================================================================
  // Coverage
  // ==========================================================================

  cover_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) occupancy == lq_ptr_t'(ENTRIES));
  cover_replay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lq_core_replay.valid);
  cover_replay_behind_commits :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    lq_core_replay.valid && core_lq_commit.ld_count >= 3'd2);
  cover_dual_backend :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    lq_core_result[2].valid && lq_core_result[3].valid);
  cover_dual_early :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    lq_core_result[0].valid && lq_core_result[1].valid);

  // ==========================================================================
  // Replays owed to invalidation and eviction notices
  // ==========================================================================

  // Worked out from the notices, the entries and the E4 outcomes alone. A
  // notice of cycle c meets every load performed by the end of c, claims of c
  // included, and every load that performs in E4 in c+1. A load it meets may
  // commit in c+2 at the latest unless its replay has been shown.
  logic       [NUM_INVAL-1:0] notice_valid_q;
  line_addr_t [NUM_INVAL-1:0] notice_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_valid_q <= '0;
    end else begin
      for (int port = 0; port < NUM_INVAL; port++) begin
        notice_valid_q[port] <= mhu_lq_inval[port].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int port = 0; port < NUM_INVAL; port++) begin
      if (mhu_lq_inval[port].valid) begin
        notice_line_q[port] <= mhu_lq_inval[port].line;
      end
    end
  end

  logic [ENTRIES-1:0] inval_owed_q;
  logic [ENTRIES-1:0] inval_fresh_q;
  logic [ENTRIES-1:0] inval_shown_q;
  logic [ENTRIES-1:0] inval_owed;
  logic [ENTRIES-1:0] inval_shown;

  always_comb begin
    notice_meets = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      line_addr_t line_a;
      line_a = entry_data_q[entry].paddr[PALEN-1:LINE_OFF_W];
      for (int port = 0; port < NUM_INVAL; port++) begin
        if (notice_valid_q[port] && entry_valid[entry] && entry_ctrl_q[entry].perf
            && (line_a == notice_line_q[port]
                || (entry_ctrl_q[entry].line_b_valid
                    && entry_data_q[entry].line_b == notice_line_q[port]))) begin
          notice_meets[entry] = 1'b1;
        end
      end
    end

    for (int pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin
      entry_t e4_entry;
      e4_entry = entry_of(pipe_update[pipe].lq_idx);
      for (int port = 0; port < NUM_INVAL; port++) begin
        if (notice_valid_q[port] && pipe_update[pipe].valid
            && (pipe_update[pipe].kind inside {OUT_DONE, OUT_PART})
            && entry_valid[e4_entry] && !entry_ctrl_q[e4_entry].finish
            && pipe_update[pipe].paddr[PALEN-1:LINE_OFF_W] == notice_line_q[port]) begin
          notice_meets[e4_entry] = 1'b1;
        end
      end
    end

    notice_meets = notice_meets & ~commit_mask & ~kill_mask;
  end

  // A read that returns no data clears the performed bit, and the debt with it
  always_comb begin
    for (int entry = 0; entry < ENTRIES; entry++) begin
      inval_owed[entry]  = inval_owed_q[entry] && entry_valid[entry] && entry_ctrl_q[entry].perf;
      inval_shown[entry] = lq_core_replay.valid && replay_match[entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_owed_q  <= '0;
      inval_fresh_q <= '0;
      inval_shown_q <= '0;
    end else begin
      inval_owed_q  <= (inval_owed | notice_meets) & ~commit_mask & ~kill_mask;
      inval_fresh_q <= notice_meets & ~inval_owed;
      inval_shown_q <= (inval_owed | notice_meets) & (inval_shown_q | inval_shown);
    end
  end

  // Commits in the two cycles after the notice keep their data
  inval_owed_replay_shown :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (commit_mask & inval_owed & ~inval_fresh_q & ~inval_shown_q) == '0);

endmodule
