// ============================================================================
// wd_mhu_checker.sv  Handshake, snoop and exclusivity assertions of the MHU
// ============================================================================

// bind wd_mhu wd_mhu_checker #(.STACK_CACHE(STACK_CACHE)) u_checker (.*);

// Reset is used asynchronously by the counters and synchronously by the
// assertions' disable conditions
/* verilator lint_off SYNCASYNCNET */

module wd_mhu_checker
  import wd_pkg::*;
  import wd_mhu_pkg::*;
#(
    parameter bit STACK_CACHE = 1'b1
) (
    // The checker looks at some fields of each port only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,
    input logic live_q,

    input wd_miss_req_t   [NUM_MISS_PORTS-1:0] cache_mhu_miss,
    input wd_miss_rsp_t   [NUM_MISS_PORTS-1:0] mhu_cache_miss_rsp,
    input wd_mshr_wake_t                       mhu_all_wake,
    input wd_line_inval_t [     NUM_INVAL-1:0] mhu_all_inval,
    input wd_nc_req_t                          lq_mhu_nc_req,
    input logic                                mhu_lq_nc_ready,
    input wd_nc_req_t                          sq_mhu_nc_req,
    input logic                                mhu_sq_nc_ready,

    input wd_coh_req_t    mhu_dc_coh_req,
    input logic           dc_mhu_coh_ready,
    input wd_coh_rsp_t    dc_mhu_coh_rsp,
    input wd_fill_req_t   mhu_dc_fill,
    input logic           dc_mhu_fill_ready,
    input wd_fill_done_t  dc_mhu_fill_done,
    input wd_victim_t     dc_mhu_victim,
    input wd_line_inval_t mhu_dc_hold,
    input wd_way_hold_t   [MSHR_ENTRIES-1:0] mhu_dc_load_hold,
    input wd_coh_req_t    mhu_sc_coh_req,
    input logic           sc_mhu_coh_ready,
    input wd_coh_rsp_t    sc_mhu_coh_rsp,
    input wd_fill_req_t   mhu_sc_fill,
    input logic           sc_mhu_fill_ready,
    input wd_fill_done_t  sc_mhu_fill_done,
    input wd_victim_t     sc_mhu_victim,
    input wd_way_hold_t   [MSHR_ENTRIES-1:0] mhu_sc_load_hold,

    input wd_l2_req_t  mhu_l2_req,
    input logic        l2_mhu_req_ready,
    input wd_l2_snp_t  l2_mhu_snp,
    input logic        mhu_l2_snp_ready,
    input wd_l2_srsp_t mhu_l2_srsp,
    input logic        l2_mhu_srsp_ready,
    input wd_l2_rsp_t  l2_mhu_rsp,
    input logic        mhu_l2_rsp_ready,
    input wd_l2_ack_t  mhu_l2_ack,
    input logic        l2_mhu_ack_ready,

    // Internal
    input logic           snoop_all_busy,
    input logic           snoop_all_accept,
    input logic           wb_mshr_fill_dc_ok,
    input logic           wb_mshr_fill_sc_ok,
    input logic           coh_mshr_lookup_dc_taken,
    input logic           coh_mshr_lookup_sc_taken,
    input logic           l2_mshr_get_taken,
    input wd_line_inval_t mshr_snoop_fill_dc,
    input wd_line_inval_t mshr_snoop_fill_sc,
    input snoop_probe_t   snoop_all_probe,
    input probe_rsp_t     mshr_snoop_probe_rsp,
    input probe_rsp_t     wb_snoop_probe_rsp,
    input wd_line_inval_t snoop_all_inval,
    input logic           wb_snoop_evict_due,

    // First waiters
    input wd_line_inval_t                      cb_mhu_dc_write,
    input wd_cache_wr_rsp_t                    dc_cb_wr_rsp,
    input wd_line_inval_t                      cb_mhu_sc_write,
    input wd_cache_wr_rsp_t                    sc_cb_wr_rsp,
    input logic             [MSHR_ENTRIES-1:0] mshr_all_waiting,
    input logic             [MSHR_ENTRIES-1:0] mshr_all_release,
    input line_addr_t       [MSHR_ENTRIES-1:0] mshr_all_line,
    input logic             [MSHR_ENTRIES-1:0] mshr_all_to_stack,

    // Atomic snoop hold
    input logic       sq_mhu_atomic_done,
    input wd_resv_t   dc_mhu_resv,
    input logic       mshr_snoop_hold,
    input line_addr_t mshr_snoop_hold_line,
    input logic       mshr_snoop_load_hold
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned SnoopBound = 8;

  logic srsp_fire;
  logic snp_fire;
  logic answer_done;

  assign srsp_fire = mhu_l2_srsp.valid && l2_mhu_srsp_ready;
  assign snp_fire = l2_mhu_snp.valid && mhu_l2_snp_ready;
  assign answer_done = srsp_fire && mhu_l2_srsp.last
                    && (mhu_l2_srsp.op inside {SRSP_ACK, SRSP_ACK_DATA});

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_quiet_in_reset :
  assert property (@(posedge clk_i)
    !live_q |-> !mhu_l2_snp_ready && !mhu_l2_rsp_ready && !mhu_lq_nc_ready && !mhu_sq_nc_ready
             && !mhu_l2_req.valid && !mhu_l2_srsp.valid && !mhu_l2_ack.valid
             && !mhu_dc_coh_req.valid && !mhu_sc_coh_req.valid
             && !mhu_dc_fill.valid && !mhu_sc_fill.valid && !mhu_all_wake.valid);

  logic [NUM_MISS_PORTS-1:0] miss_taken;

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      miss_taken[port] = mhu_cache_miss_rsp[port].accepted;
    end
  end

  a_no_miss_taken_in_reset :
  assert property (@(posedge clk_i) !live_q |-> miss_taken == '0);

  a_rsp_always_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q |-> mhu_l2_rsp_ready);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mhu_l2_req.valid && !l2_mhu_req_ready |=> mhu_l2_req.valid && $stable(
      mhu_l2_req
  ));

  a_srsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mhu_l2_srsp.valid && !l2_mhu_srsp_ready |=> mhu_l2_srsp.valid && $stable(
      mhu_l2_srsp
  ));

  a_ack_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mhu_l2_ack.valid && !l2_mhu_ack_ready |=> mhu_l2_ack.valid && $stable(
      mhu_l2_ack
  ));

  a_dc_fill_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mhu_dc_fill.valid && !dc_mhu_fill_ready |=> mhu_dc_fill.valid && $stable(
      mhu_dc_fill
  ));

  a_sc_fill_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mhu_sc_fill.valid && !sc_mhu_fill_ready |=> mhu_sc_fill.valid && $stable(
      mhu_sc_fill
  ));

  // A two-beat message sends its second beat next, for the same line
  a_srsp_second_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    srsp_fire && !mhu_l2_srsp.last |=> mhu_l2_srsp.valid && mhu_l2_srsp.beat
                                      && $stable(
      mhu_l2_srsp.op
  ) && $stable(
      mhu_l2_srsp.line
  ));

  a_srsp_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mhu_l2_srsp.valid && !mhu_l2_srsp.beat
      |-> mhu_l2_srsp.last == (mhu_l2_srsp.op inside {SRSP_ACK, SRSP_EVICT}));

  // ==========================================================================
  // Snoops
  // ==========================================================================

  // Unanswered snoops and the age of each, oldest first; answers come in order
  logic [1:0] open_q;
  int         age_q   [2];
  logic       stalled;

  assign stalled = mhu_l2_srsp.valid && !l2_mhu_srsp_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q   <= '0;
      age_q[0] <= 0;
      age_q[1] <= 0;
    end else begin
      int ages [2];
      int open;
      open = int'(open_q);
      for (int slot = 0; slot < 2; slot++) begin
        ages[slot] = (slot < open && !stalled) ? age_q[slot] + 1 : age_q[slot];
      end
      if (answer_done) begin
        ages[0] = ages[1];
        ages[1] = 0;
        open    = open - 1;
      end
      if (snp_fire) begin
        ages[open] = 0;
        open       = open + 1;
      end
      open_q   <= 2'(open);
      age_q[0] <= ages[0];
      age_q[1] <= ages[1];
    end
  end

  a_snoop_throttle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q == 2'd2 |-> !mhu_l2_snp_ready);

  a_answer_for_open_snoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_done |-> open_q != 2'd0);

  a_snoop_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (open_q != 2'd0 |-> age_q[0] <= SnoopBound - 1)
    and (answer_done |-> age_q[0] + 1 <= SnoopBound));

  // Fills and snoops of other lines overlap. The fill lines given to the
  // snoop pipeline are checked against the fill ports here.
  logic dc_filling;
  logic sc_filling;
  logic fill_line_offered;
  logic snoop_free;

  assign dc_filling = mhu_dc_fill.valid;
  assign sc_filling = STACK_CACHE && u_mshr.sc_fill_active_q;

  // ==========================================================================
  // Fill priority
  // ==========================================================================

  // Fill cycles of each port: a line waiting while the port is free and has
  // writeback room, counted from the start of the wait or the last fill
  // start. From the cycle after the FILL_WAIT-th, the port has priority and
  // snoops are held off until a fill starts, except in cycles without
  // writeback room.
  localparam int unsigned FillStartBound = FILL_WAIT + 6;

  logic dc_line_waiting;
  logic sc_line_waiting;
  logic dc_fill_counted;
  logic sc_fill_counted;
  logic dc_fill_cleared;
  logic sc_fill_cleared;
  int   dc_fill_cycles_q;
  int   sc_fill_cycles_q;
  logic dc_priority_q;
  logic sc_priority_q;
  logic fill_priority;

  always_comb begin
    dc_line_waiting = 1'b0;
    sc_line_waiting = 1'b0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      if (u_mshr.entry_q[idx].phase == MS_FILL) begin
        if (u_mshr.entry_q[idx].to_stack) begin
          sc_line_waiting = STACK_CACHE;
        end else begin
          dc_line_waiting = 1'b1;
        end
      end
    end
  end

  assign dc_fill_counted = live_q && dc_line_waiting && wb_mshr_fill_dc_ok;
  assign sc_fill_counted = live_q && sc_line_waiting && wb_mshr_fill_sc_ok;
  assign dc_fill_cleared = dc_filling || !dc_line_waiting;
  assign sc_fill_cleared = sc_filling || !sc_line_waiting;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_fill_cycles_q <= 0;
      sc_fill_cycles_q <= 0;
      dc_priority_q    <= 1'b0;
      sc_priority_q    <= 1'b0;
    end else begin
      if (dc_fill_cleared) begin
        dc_fill_cycles_q <= 0;
        dc_priority_q    <= 1'b0;
      end else if (dc_fill_counted) begin
        dc_fill_cycles_q <= dc_fill_cycles_q + 1;
        if (dc_fill_cycles_q + 1 >= int'(FILL_WAIT)) begin
          dc_priority_q <= 1'b1;
        end
      end
      if (sc_fill_cleared) begin
        sc_fill_cycles_q <= 0;
        sc_priority_q    <= 1'b0;
      end else if (sc_fill_counted) begin
        sc_fill_cycles_q <= sc_fill_cycles_q + 1;
        if (sc_fill_cycles_q + 1 >= int'(FILL_WAIT)) begin
          sc_priority_q <= 1'b1;
        end
      end
    end
  end

  assign fill_priority = (dc_priority_q && !dc_filling && wb_mshr_fill_dc_ok)
                      || (sc_priority_q && !sc_filling && wb_mshr_fill_sc_ok);

  a_fill_priority_holds_snoops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_priority |-> !mhu_l2_snp_ready);

  // A port with a line waiting, free and with writeback room starts a fill
  // by its 22nd fill cycle, whatever snoops arrive
  a_fill_start_dc_cycles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    live_q && dc_line_waiting && !dc_filling && wb_mshr_fill_dc_ok
      |-> dc_fill_cycles_q < int'(FillStartBound));

  a_fill_start_sc_cycles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    live_q && sc_line_waiting && !sc_filling && wb_mshr_fill_sc_ok
      |-> sc_fill_cycles_q < int'(FillStartBound));
  assign fill_line_offered = l2_mhu_snp.valid
                          && ((dc_filling && (l2_mhu_snp.line == mhu_dc_fill.line))
                              || (sc_filling && (l2_mhu_snp.line == mhu_sc_fill.line)));

  a_fill_line_copy_dc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mshr_snoop_fill_dc.valid == dc_filling
    && (!dc_filling || (mshr_snoop_fill_dc.line == mhu_dc_fill.line)));

  a_fill_line_copy_sc :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mshr_snoop_fill_sc.valid == sc_filling
    && (!sc_filling || (mshr_snoop_fill_sc.line == mhu_sc_fill.line)));

  // No snoop of a line on a fill port is accepted, and no fill starts while
  // a snoop is accepted or looks up the caches
  a_no_snoop_of_fill_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_fire |-> !fill_line_offered);

  a_no_fill_start_under_lookup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_all_busy || snoop_all_accept |-> !u_mshr.dc_fill_start && !u_mshr.sc_fill_start);

  // A snoop with a free slot, no hold, no eviction due, no fill priority,
  // no fill of its own line and both coherence ports ready is accepted,
  // fills of other lines or not
  assign snoop_free = live_q && l2_mhu_snp.valid && (open_q != 2'd2) && !wb_snoop_evict_due
                   && !(mshr_snoop_hold && (l2_mhu_snp.line == mshr_snoop_hold_line))
                   && !mshr_snoop_load_hold && !fill_priority && !fill_line_offered
                   && dc_mhu_coh_ready && (!STACK_CACHE || sc_mhu_coh_ready);

  a_snoop_taken_beside_fills :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_free |-> mhu_l2_snp_ready);

  // Grant window of each MSHR, from its first good grant beat to its
  // acknowledgement. A grant with error installs nothing and closes it.
  logic [MSHR_ENTRIES-1:0] granted_q;
  logic [MSHR_ENTRIES-1:0] granted_hit;
  logic                    grant_fire;
  logic                    ack_fire;

  assign grant_fire = l2_mhu_rsp.valid && mhu_l2_rsp_ready
                   && (l2_mhu_rsp.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M});
  assign ack_fire = mhu_l2_ack.valid && l2_mhu_ack_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
    end else begin
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        if (ack_fire && mhu_l2_ack.id == L2_ID_W'(idx)) begin
          granted_q[idx] <= 1'b0;
        end else if (grant_fire && l2_mhu_rsp.id == L2_ID_W'(idx)) begin
          granted_q[idx] <= !l2_mhu_rsp.error;
        end
      end
    end
  end

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      granted_hit[idx] = granted_q[idx] && (mshr_all_line[idx] == l2_mhu_snp.line)
                      && !(ack_fire && mhu_l2_ack.id == L2_ID_W'(idx));
    end
  end

  // The L2 sends no snoop for a line between its grant and the acknowledgement
  a_no_snoop_in_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snp_fire |-> granted_hit == '0);

  a_probe_one_place :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_all_probe.valid |-> !(mshr_snoop_probe_rsp.hit && wb_snoop_probe_rsp.hit));

  a_inval_slots_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snoop_all_inval.valid |-> !sc_mhu_victim.valid);

  // ==========================================================================
  // Install holds of loads and commit-buffer writes
  // ==========================================================================

  // The load_ names below cover the holds of both kinds of first waiter

  logic [MSHR_ENTRIES-1:0] load_held;
  logic [MSHR_ENTRIES-1:0] load_held_offered;
  logic [MSHR_ENTRIES-1:0] load_install_due;
  logic                    load_line_offered;

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      load_held[idx]         = u_mshr.u_hold.load_hold_q[idx];
      load_held_offered[idx] = load_held[idx] && l2_mhu_snp.valid
                            && (l2_mhu_snp.line == mshr_all_line[idx]);
      load_install_due[idx]  = ((dc_mhu_fill_done.valid
                                 && (dc_mhu_fill_done.mshr == mshr_idx_t'(idx)))
                                || (sc_mhu_fill_done.valid
                                    && (sc_mhu_fill_done.mshr == mshr_idx_t'(idx))))
                            && (u_mshr.entry_q[idx].waiter inside {WAITER_LOAD, WAITER_STORE})
                            && (u_mshr.entry_d[idx].phase == MS_HOLD)
                            && (u_mshr.entry_d[idx].waiter == u_mshr.entry_q[idx].waiter);
    end
  end

  assign load_line_offered = |load_held_offered;

  // No snoop of a line held for a load is accepted
  a_load_hold_keeps_snoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_fire |-> !load_line_offered);

  // Consecutive cycles of each entry's hold
  int load_age_q[MSHR_ENTRIES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        load_age_q[idx] <= 0;
      end
    end else begin
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        load_age_q[idx] <= load_held[idx] ? load_age_q[idx] + 1 : 0;
      end
    end
  end

  // An install for the miss of a load or a commit-buffer write starts the
  // hold in the next cycle, unless a snoop of the line is offered in the
  // install cycle, which only happens after a migration and may be owed by
  // an ended hold. The hold lasts for LOAD_HOLD cycles at most and only while
  // that first waiter is in place.
  for (genvar idx = 0; idx < MSHR_ENTRIES; idx++) begin : g_load_hold
    a_load_hold_starts :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_install_due[idx]
      && !(l2_mhu_snp.valid && (l2_mhu_snp.line == u_mshr.entry_q[idx].line))
      |=> load_held[idx]);

    a_load_hold_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_held[idx] |-> load_age_q[idx] < int'(LOAD_HOLD));

    a_load_hold_waiter :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_held[idx] |-> (u_mshr.entry_q[idx].phase == MS_HOLD)
                         && (u_mshr.entry_q[idx].waiter inside {WAITER_LOAD, WAITER_STORE}));
  end

  // A snoop refused by a load hold that has ended, still offered. Until it
  // is accepted, no hold of either kind may start on its line.
  logic       load_refused_q;
  line_addr_t load_refused_line_q;
  logic       load_owed_start;
  logic       load_owed;
  line_addr_t load_owed_line;
  logic       load_owed_q;
  line_addr_t load_owed_line_q;
  logic       load_owed_offered;
  logic       load_blocked_q;
  line_addr_t load_blocked_line_q;

  assign load_owed_start = load_refused_q && !load_line_offered && l2_mhu_snp.valid
                        && (l2_mhu_snp.line == load_refused_line_q);
  assign load_owed         = load_owed_start || load_owed_q;
  assign load_owed_line    = load_owed_start ? load_refused_line_q : load_owed_line_q;
  assign load_owed_offered = load_owed && l2_mhu_snp.valid && (l2_mhu_snp.line == load_owed_line);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_refused_q      <= 1'b0;
      load_refused_line_q <= '0;
      load_owed_q         <= 1'b0;
      load_owed_line_q    <= '0;
      load_blocked_q      <= 1'b0;
      load_blocked_line_q <= '0;
    end else begin
      load_refused_q      <= load_line_offered && !snp_fire;
      load_refused_line_q <= l2_mhu_snp.line;
      load_owed_q         <= load_owed_offered && !snp_fire;
      load_owed_line_q    <= load_owed_line;
      load_blocked_q      <= load_owed_offered;
      load_blocked_line_q <= load_owed_line;
    end
  end

  // A hold that was already on the line, of the other kind, may go on
  logic [MSHR_ENTRIES-1:0] load_held_q;
  logic                    shared_held_q;
  line_addr_t              shared_line_q;
  logic [MSHR_ENTRIES-1:0] load_start_blocked;
  logic                    shared_start_blocked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_held_q   <= '0;
      shared_held_q <= 1'b0;
      shared_line_q <= '0;
    end else begin
      load_held_q   <= load_held;
      shared_held_q <= mshr_snoop_hold;
      shared_line_q <= mshr_snoop_hold_line;
    end
  end

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      load_start_blocked[idx] = load_held[idx] && !load_held_q[idx]
                             && (mshr_all_line[idx] == load_blocked_line_q);
    end
  end

  assign shared_start_blocked = mshr_snoop_hold && (mshr_snoop_hold_line == load_blocked_line_q)
                             && !(shared_held_q && (shared_line_q == load_blocked_line_q));

  a_load_no_back_to_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_blocked_q |-> !(|load_start_blocked) && !shared_start_blocked);

  // ==========================================================================
  // Atomic snoop hold
  // ==========================================================================

  // Longest run of one line's hold: install, then reservation, then the SC
  localparam int unsigned HoldChainMax = 2 * ATOMIC_HOLD + LRSC_HOLD;

  logic offered_held;

  assign offered_held = mshr_snoop_hold && l2_mhu_snp.valid
                     && (l2_mhu_snp.line == mshr_snoop_hold_line);

  // Cycles the hold has stayed on one line
  int         hold_age;
  int         hold_age_q;
  logic       hold_prev_q;
  line_addr_t hold_prev_line_q;

  assign hold_age = (hold_prev_q && (mshr_snoop_hold_line == hold_prev_line_q)) ? hold_age_q : 0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_age_q       <= 0;
      hold_prev_q      <= 1'b0;
      hold_prev_line_q <= '0;
    end else begin
      hold_age_q       <= mshr_snoop_hold ? hold_age + 1 : 0;
      hold_prev_q      <= mshr_snoop_hold;
      hold_prev_line_q <= mshr_snoop_hold_line;
    end
  end

  // No snoop to the held line is accepted
  a_hold_keeps_snoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    snp_fire && mshr_snoop_hold |-> l2_mhu_snp.line != mshr_snoop_hold_line);

  a_hold_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mshr_snoop_hold |-> hold_age < int'(HoldChainMax));

  // MSHR the atomic waits on, whichever access allocated it. An install in S
  // keeps it, since the MSHR then asks for M again.
  logic                          atomic_miss;
  logic                          atomic_waiting;
  mshr_idx_t                     atomic_mshr;
  logic                          atomic_waiting_q;
  mshr_idx_t                     atomic_mshr_q;
  line_addr_t [MSHR_ENTRIES-1:0] fill_line_q;
  wd_mesi_e   [MSHR_ENTRIES-1:0] fill_state_q;
  logic                          hold_due;

  assign atomic_miss    = cache_mhu_miss[DC_ST_MISS_PORT].valid && !dc_cb_wr_rsp.valid
                       && mhu_cache_miss_rsp[DC_ST_MISS_PORT].accepted;
  assign atomic_waiting = atomic_miss || atomic_waiting_q;
  assign atomic_mshr    = atomic_miss ? mhu_cache_miss_rsp[DC_ST_MISS_PORT].mshr : atomic_mshr_q;
  assign hold_due       = dc_mhu_fill_done.valid && atomic_waiting
                       && (dc_mhu_fill_done.mshr == atomic_mshr)
                       && (fill_state_q[dc_mhu_fill_done.mshr] inside {MESI_M, MESI_E});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_waiting_q <= 1'b0;
      atomic_mshr_q    <= '0;
      fill_line_q      <= '0;
      fill_state_q     <= {MSHR_ENTRIES{MESI_I}};
    end else begin
      atomic_waiting_q <= atomic_waiting && !sq_mhu_atomic_done
                       && !hold_due
                       && !(sc_mhu_fill_done.valid && (sc_mhu_fill_done.mshr == atomic_mshr))
                       && !mshr_all_release[atomic_mshr];
      atomic_mshr_q    <= atomic_mshr;
      if (mhu_dc_fill.valid) begin
        fill_line_q[mhu_dc_fill.mshr]  <= mhu_dc_fill.line;
        fill_state_q[mhu_dc_fill.mshr] <= mhu_dc_fill.state;
      end
    end
  end

  // A snoop refused by a hold that left its line, still offered. Until it
  // is accepted, no hold of its line may start, so a cycle in which it is
  // offered keeps the hold off its line in the next cycle.
  logic       held_offer_q;
  line_addr_t held_offer_line_q;
  logic       owed_start;
  logic       owed;
  line_addr_t owed_line;
  logic       owed_q;
  line_addr_t owed_line_q;
  logic       owed_offered;
  logic       blocked_q;
  line_addr_t blocked_line_q;

  assign owed_start = held_offer_q
                   && !(mshr_snoop_hold && (mshr_snoop_hold_line == held_offer_line_q))
                   && l2_mhu_snp.valid && (l2_mhu_snp.line == held_offer_line_q);
  assign owed         = owed_start || owed_q;
  assign owed_line    = owed_start ? held_offer_line_q : owed_line_q;
  assign owed_offered = owed && l2_mhu_snp.valid && (l2_mhu_snp.line == owed_line);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_offer_q      <= 1'b0;
      held_offer_line_q <= '0;
      owed_q            <= 1'b0;
      owed_line_q       <= '0;
      blocked_q         <= 1'b0;
      blocked_line_q    <= '0;
    end else begin
      held_offer_q      <= offered_held;
      held_offer_line_q <= mshr_snoop_hold_line;
      owed_q            <= owed_offered && !snp_fire;
      owed_line_q       <= owed_line;
      blocked_q         <= owed_offered;
      blocked_line_q    <= owed_line;
    end
  end

  a_no_back_to_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    blocked_q |-> !(mshr_snoop_hold && (mshr_snoop_hold_line == blocked_line_q)));

  // Hold starts: the reservation of a performed LR, an LR entering the data
  // cache and the install for an atomic's miss, in that order, each in the
  // next cycle unless its line is owed a snoop or was held with a snoop
  // offered. A start on the line already held changes nothing, also in the
  // last cycle of that hold, so it need not find the line held.
  logic       start_due;
  line_addr_t start_line;
  logic       start_due_q;
  line_addr_t start_line_q;
  logic       start_exempt_q;

  always_comb begin
    start_due  = 1'b1;
    start_line = fill_line_q[dc_mhu_fill_done.mshr];
    if (dc_mhu_resv.set) begin
      start_line = dc_mhu_resv.line;
    end else if (dc_mhu_resv.look_start) begin
      start_line = dc_mhu_resv.look_line;
    end else if (!hold_due) begin
      start_due = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_due_q    <= 1'b0;
      start_line_q   <= '0;
      start_exempt_q <= 1'b0;
    end else begin
      start_due_q    <= start_due;
      start_line_q   <= start_line;
      start_exempt_q <= (owed_offered && (owed_line == start_line))
                     || (offered_held && (mshr_snoop_hold_line == start_line))
                     || (load_owed_offered && (load_owed_line == start_line))
                     || (load_line_offered && (l2_mhu_snp.line == start_line))
                     || (mshr_snoop_hold && (mshr_snoop_hold_line == start_line));
    end
  end

  a_hold_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_due_q && !start_exempt_q |-> mshr_snoop_hold && (mshr_snoop_hold_line == start_line_q));

  // A hold stays on its line only while an atomic installed for it, an LR
  // looking it up or a reservation of it is in place, or while it starts
  logic       install_open_q;
  line_addr_t install_line_q;
  logic       owner;
  logic       owner_q;
  line_addr_t owner_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_open_q <= 1'b0;
      install_line_q <= '0;
    end else if (hold_due) begin
      install_open_q <= 1'b1;
      install_line_q <= fill_line_q[dc_mhu_fill_done.mshr];
    end else if (sq_mhu_atomic_done) begin
      install_open_q <= 1'b0;
    end
  end

  assign owner = (dc_mhu_resv.valid && (dc_mhu_resv.line == mshr_snoop_hold_line))
              || (dc_mhu_resv.look && (dc_mhu_resv.look_line == mshr_snoop_hold_line))
              || (install_open_q && (install_line_q == mshr_snoop_hold_line))
              || (start_due && (start_line == mshr_snoop_hold_line));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q      <= 1'b0;
      owner_line_q <= '0;
    end else begin
      owner_q      <= owner;
      owner_line_q <= mshr_snoop_hold_line;
    end
  end

  a_hold_has_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mshr_snoop_hold && hold_prev_q && (mshr_snoop_hold_line == owner_line_q) |-> owner_q);

  // An atomic other than an LR completes, and so has written its line,
  // within ATOMIC_HOLD cycles of its install hold
  int   install_age_q;
  logic install_lr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_age_q <= 0;
      install_lr_q  <= 1'b0;
    end else if (hold_due) begin
      install_age_q <= 0;
      install_lr_q  <= 1'b0;
    end else begin
      install_age_q <= install_age_q + 1;
      if (dc_mhu_resv.look && (dc_mhu_resv.look_line == install_line_q)) begin
        install_lr_q <= 1'b1;
      end
    end
  end

  a_atomic_done_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    install_open_q && !install_lr_q && (install_age_q == int'(ATOMIC_HOLD) - 1)
    && mshr_snoop_hold && (mshr_snoop_hold_line == install_line_q)
    && !(dc_mhu_resv.look && (dc_mhu_resv.look_line == install_line_q))
    && !(dc_mhu_resv.valid && (dc_mhu_resv.line == install_line_q)) |-> sq_mhu_atomic_done);

  // ==========================================================================
  // Rotating picks over the MSHRs
  // ==========================================================================

  // Each counter holds the cycles in which an MSHR asked and its resource
  // served some MSHR, or for the fill ports was free and not held back. The
  // MSHR itself is served in the cycle after its count reaches 15 at the
  // latest.
  localparam int unsigned PickBound = MSHR_ENTRIES;

  typedef logic [7:0] wait_count_t;

  logic        [MSHR_ENTRIES-1:0] fill_wait_dc;
  logic        [MSHR_ENTRIES-1:0] fill_wait_sc;
  logic        [MSHR_ENTRIES-1:0] lookup_wait_dc;
  logic        [MSHR_ENTRIES-1:0] lookup_wait_sc;
  logic        [MSHR_ENTRIES-1:0] request_wait;
  logic        [MSHR_ENTRIES-1:0] wake_wait;
  logic        [MSHR_ENTRIES-1:0] ack_wait;
  logic                           fill_open_dc;
  logic                           fill_open_sc;
  wait_count_t [MSHR_ENTRIES-1:0] fill_count_q;
  wait_count_t [MSHR_ENTRIES-1:0] lookup_dc_count_q;
  wait_count_t [MSHR_ENTRIES-1:0] lookup_sc_count_q;
  wait_count_t [MSHR_ENTRIES-1:0] request_count_q;
  wait_count_t [MSHR_ENTRIES-1:0] wake_count_q;
  wait_count_t [MSHR_ENTRIES-1:0] ack_count_q;

  // A fill port is held back by a snoop accepted or looking up the caches,
  // and by a writeback buffer without room for the victim
  assign fill_open_dc = live_q && !dc_filling && wb_mshr_fill_dc_ok
                     && !snoop_all_busy && !snoop_all_accept;
  assign fill_open_sc = live_q && STACK_CACHE && !sc_filling && wb_mshr_fill_sc_ok
                     && !snoop_all_busy && !snoop_all_accept;

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      fill_wait_dc[idx] = (u_mshr.entry_q[idx].phase == MS_FILL) && !u_mshr.entry_q[idx].to_stack;
      fill_wait_sc[idx] = (u_mshr.entry_q[idx].phase == MS_FILL) && u_mshr.entry_q[idx].to_stack;
      lookup_wait_dc[idx] = u_mshr.u_arb.want_lookup_dc[idx];
      lookup_wait_sc[idx] = u_mshr.u_arb.want_lookup_sc[idx];
      request_wait[idx]   = u_mshr.u_arb.want_request[idx]
                         || (u_mshr.u_arb.get_held_q
                             && (u_mshr.u_arb.get_held_idx_q == mshr_idx_t'(idx)));
      wake_wait[idx] = u_mshr.entry_q[idx].wake_due;
      ack_wait[idx] = u_mshr.entry_q[idx].ack_due;
    end
  end

  function automatic wait_count_t count_next(wait_count_t count, logic asking, logic served);
    if (!asking) begin
      return '0;
    end
    if (served && (count != '1)) begin
      return count + 1'b1;
    end
    return count;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_count_q      <= '0;
      lookup_dc_count_q <= '0;
      lookup_sc_count_q <= '0;
      request_count_q   <= '0;
      wake_count_q      <= '0;
      ack_count_q       <= '0;
    end else begin
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        fill_count_q[idx] <= count_next(
            fill_count_q[idx],
            fill_wait_dc[idx] || fill_wait_sc[idx],
            fill_wait_dc[idx] ? fill_open_dc : fill_open_sc
        );
        lookup_dc_count_q[idx] <= count_next(
            lookup_dc_count_q[idx], lookup_wait_dc[idx], coh_mshr_lookup_dc_taken
        );
        lookup_sc_count_q[idx] <= count_next(
            lookup_sc_count_q[idx], lookup_wait_sc[idx], coh_mshr_lookup_sc_taken
        );
        request_count_q[idx] <= count_next(
            request_count_q[idx], request_wait[idx], l2_mshr_get_taken
        );
        wake_count_q[idx] <= count_next(wake_count_q[idx], wake_wait[idx], mhu_all_wake.valid);
        ack_count_q[idx] <= count_next(
            ack_count_q[idx], ack_wait[idx], mhu_l2_ack.valid && l2_mhu_ack_ready
        );
      end
    end
  end

  // A line in the fill buffer, from a grant or a migration, starts its fill
  // by the 16th cycle in which its port is free and not held back
  for (genvar idx = 0; idx < MSHR_ENTRIES; idx++) begin : g_pick_bound
    a_fill_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fill_wait_dc[idx] && fill_open_dc) || (fill_wait_sc[idx] && fill_open_sc)
        |-> fill_count_q[idx] < PickBound);

    a_lookup_dc_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_wait_dc[idx] && coh_mshr_lookup_dc_taken |-> lookup_dc_count_q[idx] < PickBound);

    a_lookup_sc_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lookup_wait_sc[idx] && coh_mshr_lookup_sc_taken |-> lookup_sc_count_q[idx] < PickBound);

    a_request_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      request_wait[idx] && l2_mshr_get_taken |-> request_count_q[idx] < PickBound);

    a_wake_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wake_wait[idx] |-> wake_count_q[idx] < PickBound);

    a_ack_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      ack_wait[idx] && l2_mhu_ack_ready |-> ack_count_q[idx] < PickBound);
  end

  // An eviction waits for the other seven at most, counted in PutM and
  // eviction notices started. A victim reported while a snoop of its line
  // is open counts from that answer, and never goes ahead of it.
  logic        [WB_ENTRIES-1:0] evict_wait;
  logic                         evict_start;
  wait_count_t [WB_ENTRIES-1:0] evict_count_q;

  assign evict_start = srsp_fire && !mhu_l2_srsp.beat
                    && (mhu_l2_srsp.op inside {SRSP_PUTM, SRSP_EVICT});

  always_comb begin
    for (int idx = 0; idx < WB_ENTRIES; idx++) begin
      evict_wait[idx] = (u_wb.entry_q[idx].phase == WB_PENDING)
                     && !(u_wb.entry_q[idx].behind && u_wb.line_snooped[idx]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_count_q <= '0;
    end else begin
      for (int idx = 0; idx < WB_ENTRIES; idx++) begin
        evict_count_q[idx] <= count_next(evict_count_q[idx], evict_wait[idx], evict_start);
      end
    end
  end

  for (genvar idx = 0; idx < WB_ENTRIES; idx++) begin : g_evict_bound
    a_evict_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      evict_wait[idx] && evict_start |-> evict_count_q[idx] < WB_ENTRIES);
  end

  a_victim_behind_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evict_start |-> !(u_wb.entry_q[mhu_l2_srsp.id[WB_W-1:0]].behind
                      && u_wb.line_snooped[mhu_l2_srsp.id[WB_W-1:0]]));

  // ==========================================================================
  // Exclusivity at the cache ports
  // ==========================================================================

  // Lines each cache holds, as seen from the fill, victim and coherence ports
  bit         held_dc       [line_addr_t];
  bit         held_sc       [line_addr_t];
  line_addr_t coh_dc_line   [          $];
  bit         coh_dc_inv    [          $];
  line_addr_t coh_sc_line   [          $];
  bit         coh_sc_inv    [          $];
  line_addr_t sc_fill_line;
  wd_mesi_e   sc_fill_state;
  logic       both_held;

  // The shadow sets are updated in place, in program order
  /* verilator lint_off BLKSEQ */
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_dc.delete();
      held_sc.delete();
      coh_dc_line.delete();
      coh_dc_inv.delete();
      coh_sc_line.delete();
      coh_sc_inv.delete();
    end else begin
      if (mhu_dc_coh_req.valid && dc_mhu_coh_ready) begin
        coh_dc_line.push_back(mhu_dc_coh_req.line);
        coh_dc_inv.push_back(mhu_dc_coh_req.inv);
      end
      if (STACK_CACHE && mhu_sc_coh_req.valid && sc_mhu_coh_ready) begin
        coh_sc_line.push_back(mhu_sc_coh_req.line);
        coh_sc_inv.push_back(mhu_sc_coh_req.inv);
      end
      if (dc_mhu_coh_rsp.valid && coh_dc_line.size() > 0) begin
        if (dc_mhu_coh_rsp.hit && coh_dc_inv[0]) held_dc.delete(coh_dc_line[0]);
        void'(coh_dc_line.pop_front());
        void'(coh_dc_inv.pop_front());
      end
      if (STACK_CACHE && sc_mhu_coh_rsp.valid && coh_sc_line.size() > 0) begin
        if (sc_mhu_coh_rsp.hit && coh_sc_inv[0]) held_sc.delete(coh_sc_line[0]);
        void'(coh_sc_line.pop_front());
        void'(coh_sc_inv.pop_front());
      end
      if (dc_mhu_victim.valid) held_dc.delete(dc_mhu_victim.line);
      if (STACK_CACHE && sc_mhu_victim.valid) held_sc.delete(sc_mhu_victim.line);
      if (dc_mhu_fill_done.valid && mhu_dc_fill.state != MESI_I) held_dc[mhu_dc_fill.line] = 1'b1;
      if (STACK_CACHE && mhu_sc_fill.valid && sc_mhu_fill_ready) begin
        sc_fill_line  <= mhu_sc_fill.line;
        sc_fill_state <= mhu_sc_fill.state;
      end
      if (STACK_CACHE && sc_mhu_fill_done.valid && sc_fill_state != MESI_I) begin
        held_sc[sc_fill_line] = 1'b1;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  always_comb begin
    both_held = 1'b0;
    if (mhu_dc_fill.valid && held_sc.exists(mhu_dc_fill.line)) both_held = 1'b1;
    if (mhu_sc_fill.valid && held_dc.exists(mhu_sc_fill.line)) both_held = 1'b1;
  end

  a_exclusive_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !both_held);

  a_fills_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mhu_dc_fill.valid && mhu_sc_fill.valid |-> mhu_dc_fill.line != mhu_sc_fill.line);

  // No two busy MSHRs hold one line, which the exclusivity proof relies on
  logic line_in_two_mshrs;

  always_comb begin
    line_in_two_mshrs = 1'b0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      for (int other = idx + 1; other < MSHR_ENTRIES; other++) begin
        line_in_two_mshrs |= (u_mshr.entry_q[idx].phase != MS_FREE)
            && (u_mshr.entry_q[other].phase != MS_FREE)
            && (u_mshr.entry_q[idx].line == u_mshr.entry_q[other].line);
      end
    end
  end

  a_one_mshr_a_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !line_in_two_mshrs);

  // ==========================================================================
  // Held lines and first waiters
  // ==========================================================================

  // A line held for an open first waiter is neither read out of its cache
  // for a migration nor given to a miss of the other side.
  logic [MSHR_ENTRIES-1:0] held_read_out;
  logic [MSHR_ENTRIES-1:0] held_taken_other;

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      held_read_out[idx] = mshr_all_waiting[idx] && (mshr_all_to_stack[idx]
          ? (mhu_sc_coh_req.valid && !mhu_sc_coh_req.snoop && mhu_sc_coh_req.inv
             && mhu_sc_coh_req.line == mshr_all_line[idx])
          : (mhu_dc_coh_req.valid && !mhu_dc_coh_req.snoop && mhu_dc_coh_req.inv
             && mhu_dc_coh_req.line == mshr_all_line[idx]));
      held_taken_other[idx] = 1'b0;
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        held_taken_other[idx] |= mshr_all_waiting[idx] && cache_mhu_miss[port].valid
            && mhu_cache_miss_rsp[port].accepted
            && cache_mhu_miss[port].line == mshr_all_line[idx]
            && (STACK_CACHE && port > NUM_LD_PIPES) != mshr_all_to_stack[idx];
      end
    end
  end

  a_held_not_read_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_read_out == '0);

  a_held_not_given_away :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_taken_other == '0);

  a_release_after_waiter :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mshr_all_release & mshr_all_waiting) == '0);

  // Commit-buffer writes in flight at each store port fit the line tracker
  int unsigned dc_writes_open;
  int unsigned sc_writes_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_writes_open <= 0;
      sc_writes_open <= 0;
    end else begin
      dc_writes_open <= dc_writes_open + 32'(cb_mhu_dc_write.valid) - 32'(dc_cb_wr_rsp.valid);
      sc_writes_open <= sc_writes_open + 32'(cb_mhu_sc_write.valid) - 32'(sc_cb_wr_rsp.valid);
    end
  end

  a_dc_write_answered_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dc_cb_wr_rsp.valid |-> dc_writes_open > 0);
  a_sc_write_answered_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sc_cb_wr_rsp.valid |-> sc_writes_open > 0);
  a_dc_writes_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dc_writes_open <= WR_TRACK_DEPTH);
  a_sc_writes_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sc_writes_open <= WR_TRACK_DEPTH);

  c_held_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mshr_all_waiting != '0);

  // ==========================================================================
  // Evictions under holds and busy snoop slots
  // ==========================================================================

  // The held line is in the data cache and the caches are exclusive, so
  // neither cache reports it as a victim while the hold lasts. A victim is
  // chosen at most a few cycles before its report, and the hold cannot start
  // in between because the only fill in flight is the one reporting it.
  a_held_not_dc_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dc_mhu_victim.valid && mhu_dc_hold.valid |-> dc_mhu_victim.line != mhu_dc_hold.line);

  a_held_not_sc_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    STACK_CACHE && sc_mhu_victim.valid && mhu_dc_hold.valid
      |-> sc_mhu_victim.line != mhu_dc_hold.line);

  // No line held for a load is the victim of the cache that installed it.
  // A load hold starts only in the cycle after an install on its cache's
  // fill port, and the fill reporting a victim is the only one in flight on
  // that port, so a hold open at the report was open at the pick.
  logic dc_victim_load_held;
  logic sc_victim_load_held;

  always_comb begin
    dc_victim_load_held = 1'b0;
    sc_victim_load_held = 1'b0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      if (load_held[idx] && !mshr_all_to_stack[idx] && dc_mhu_victim.valid
          && (dc_mhu_victim.line == mshr_all_line[idx])) begin
        dc_victim_load_held = 1'b1;
      end
      if (load_held[idx] && mshr_all_to_stack[idx] && sc_mhu_victim.valid
          && (sc_mhu_victim.line == mshr_all_line[idx])) begin
        sc_victim_load_held = 1'b1;
      end
    end
  end

  a_load_held_not_dc_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dc_victim_load_held);

  a_load_held_not_sc_victim :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(STACK_CACHE && sc_victim_load_held));

  // A record is valid for one cache exactly while its entry holds a load
  for (genvar idx = 0; idx < MSHR_ENTRIES; idx++) begin : g_load_record
    a_load_record_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (mhu_dc_load_hold[idx].valid || mhu_sc_load_hold[idx].valid) == load_held[idx]
      && !(mhu_dc_load_hold[idx].valid && mhu_sc_load_hold[idx].valid));
  end

  // Once EVICT_AHEAD answers have gone ahead of a waiting eviction, no snoop
  // is accepted until an eviction starts
  a_evict_due_holds_snoops :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_snoop_evict_due |-> !mhu_l2_snp_ready);

  // A victim behind a snoop of its line counts as waiting here
  logic [WB_ENTRIES-1:0] evict_pending;

  always_comb begin
    for (int idx = 0; idx < WB_ENTRIES; idx++) begin
      evict_pending[idx] = (u_wb.entry_q[idx].phase == WB_PENDING);
    end
  end

  a_evict_due_only_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_snoop_evict_due |-> evict_pending != '0);

  // Cycles with l2_mhu_srsp_ready high in which each entry has waited. While
  // an eviction waits, every such cycle carries a beat. Between two eviction
  // starts at most EVICT_AHEAD answers plus the two open ones go, each of at
  // most two beats, and an entry waits for the seven others at most. With
  // one beat of a message already under way, the entry's first beat is
  // taken by the 80th such cycle.
  localparam int unsigned EvictSrspBound = 2 + 2 * (WB_ENTRIES - 1)
                                         + 2 * WB_ENTRIES * (EVICT_AHEAD + SNOOP_SLOTS);

  typedef logic [7:0] srsp_count_t;

  srsp_count_t [WB_ENTRIES-1:0] evict_srsp_count_q;
  int unsigned                  evict_srsp_worst_q;
  int unsigned                  evict_due_cycles_q;
  int unsigned                  evict_snoops_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_srsp_count_q <= '0;
    end else begin
      for (int idx = 0; idx < WB_ENTRIES; idx++) begin
        if (!evict_wait[idx]) begin
          evict_srsp_count_q[idx] <= '0;
        end else if (l2_mhu_srsp_ready && (evict_srsp_count_q[idx] != '1)) begin
          evict_srsp_count_q[idx] <= evict_srsp_count_q[idx] + 1'b1;
        end
      end
    end
  end

  for (genvar idx = 0; idx < WB_ENTRIES; idx++) begin : g_evict_srsp_bound
    a_evict_srsp_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      evict_wait[idx] |-> evict_srsp_count_q[idx] < EvictSrspBound);
  end

  // Figures for the tests that drive these cases, printed once at the end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evict_srsp_worst_q  <= 0;
      evict_due_cycles_q  <= 0;
      evict_snoops_held_q <= 0;
    end else begin
      for (int idx = 0; idx < WB_ENTRIES; idx++) begin
        if (evict_wait[idx] && l2_mhu_srsp_ready
            && (int'(evict_srsp_count_q[idx]) + 1 > evict_srsp_worst_q)) begin
          evict_srsp_worst_q <= int'(evict_srsp_count_q[idx]) + 1;
        end
      end
      if (wb_snoop_evict_due) begin
        evict_due_cycles_q <= evict_due_cycles_q + 1;
      end
      if (wb_snoop_evict_due && l2_mhu_snp.valid) begin
        evict_snoops_held_q <= evict_snoops_held_q + 1;
      end
    end
  end

  final begin
    if (evict_srsp_worst_q > 0) begin
      $display("measure: evictions waited at most %0d of %0d ready snoop-response cycles, snoops held off for them in %0d cycles (%0d with a snoop offered)",
               evict_srsp_worst_q, EvictSrspBound, evict_due_cycles_q, evict_snoops_held_q);
    end
  end

endmodule
