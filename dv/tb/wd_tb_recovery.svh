// ============================================================================
// wd_tb_recovery.svh  Recovery and flush timing tests
// ============================================================================

class wd_tb_recovery extends wd_tb_kill;

  // Event kinds set against each recovery and flush
  localparam int EV_ALLOC_LD     = 0;
  localparam int EV_ALLOC_ST     = 1;
  localparam int EV_LQ_FULL      = 2;
  localparam int EV_SQ_FULL      = 3;
  localparam int EV_CLAIM        = 4;
  localparam int EV_RESULT       = 5;
  localparam int EV_REPLAY       = 6;
  localparam int EV_SNOOP_INV    = 7;
  localparam int EV_COMMIT       = 8;
  localparam int EV_STORE_ISSUE  = 9;
  localparam int EV_WALK         = 10;
  localparam int EV_KILL_ALLOC   = 11;
  localparam int EV_KILL_D4      = 12;
  localparam int EV_KILL_D6      = 13;
  localparam int EV_KILL_I4      = 14;
  localparam int EV_KILL_STORE   = 15;
  localparam int EV_KINDS        = 16;

  // Triggers that release a held mispredicted branch
  localparam int TRIG_DECODE_LOAD  = 0;
  localparam int TRIG_DECODE_STORE = 1;
  localparam int TRIG_ISSUE_LOAD   = 2;
  localparam int TRIG_ISSUE_STORE  = 3;
  localparam int TRIG_CLAIM        = 4;
  localparam int TRIG_SNOOP        = 5;
  localparam int TRIG_REPLAY       = 6;
  localparam int TRIG_WALK         = 7;
  localparam int TRIG_HEAD         = 8;
  localparam int TRIG_FULL         = 9;
  localparam int TRIG_SLOW_STORE   = 10;
  localparam int TRIG_INNER        = 11;

  localparam longint HOLD = 64'sh7fff_ffff_ffff;

  typedef struct {
    int trigger;
    int delay;
    int gap;
    int flush_gap;
  } wd_tb_steer_t;

  // A count a test requires at recovery positions first to last
  typedef struct {
    int kind;
    int low;
    int first;
    int last;
  } wd_tb_goal_t;

  // Attempts of one plan entry whose position was missed while short
  localparam int RETRY_LIMIT = 3;

  string event_names[EV_KINDS] = '{"alloc_load", "alloc_store", "lq_full_alloc", "sq_full_alloc",
                                   "claim", "result", "replay", "snoop_inval", "commit",
                                   "store_issue", "walk_start", "killed_alloc", "killed_d4",
                                   "killed_d6", "killed_i4", "killed_store_issue"};

  // Port monitor
  bit           rec_watch;
  int           events[longint];
  longint       recover_cycles[$];
  longint       flush_cycles[$];
  bit           killed_seen[longint];
  int           kill_count[2][EV_KINDS][5];
  int           next_lq;
  int           next_sq;
  longint       lq_reset_cycle;
  longint       sq_reset_cycle;
  int           alloc_checked_after[2][3];
  int           in_own_cycle;
  int           commit_with_recovery;
  int           back_to_back[3];
  int           flush_after[3];
  int           forced_flushes;
  int           killed_walks;
  logic [35:0]  killed_vpns[logic [35:0]];
  longint       last_recovery = -100;

  // Scheduler
  bit           steering;
  wd_tb_steer_t plan[$];
  int           plan_next;
  wd_tb_uop     steered;
  wd_tb_steer_t current;
  longint       steer_start;
  bit           scheduled;
  int           fired[12];
  int           timeouts;
  longint       flush_due = -1;
  int           flush_gap_armed;
  longint       snoop_at[$];
  logic [37:0]  snoop_lines[$];
  int           snoops_sent;

  // Position goals, and the judgement of each steered recovery
  wd_tb_goal_t  goals[$];
  longint       judge_due = -1;
  longint       judged_recovery;
  int           kill_before;
  int           attempts;
  bit           repeat_entry;
  int           retries;
  int           misses_left_short;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "recovery_positions":   test_recovery_positions();
      "recovery_full_queues": test_recovery_full_queues();
      "recovery_sequences":   test_recovery_sequences();
      default:                super.dispatch(name);
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------

  function void clear_monitor();
    events.delete();
    killed_seen.delete();
    recover_cycles.delete();
    flush_cycles.delete();
    foreach (kill_count[f, k, p]) kill_count[f][k][p] = 0;
    foreach (alloc_checked_after[q, p]) alloc_checked_after[q][p] = 0;
    next_lq = -1;
    next_sq = -1;
    lq_reset_cycle = -100;
    sq_reset_cycle = -100;
    in_own_cycle = 0;
    commit_with_recovery = 0;
    foreach (back_to_back[i]) back_to_back[i] = 0;
    foreach (flush_after[i]) flush_after[i] = 0;
    forced_flushes = 0;
    killed_walks = 0;
    killed_vpns.delete();
    foreach (fired[i]) fired[i] = 0;
    timeouts = 0;
    steered = null;
    plan_next = 0;
    flush_due = -1;
    snoop_at.delete();
    snoop_lines.delete();
    snoops_sent = 0;
    judge_due = -1;
    attempts = 0;
    repeat_entry = 0;
    retries = 0;
    misses_left_short = 0;
  endfunction

  static function longint event_key(int kind, longint at);
    return at * 32 + longint'(kind);
  endfunction

  function void note(int kind, longint at);
    longint key = event_key(kind, at);
    if (events.exists(key)) events[key]++;
    else events[key] = 1;
  endfunction

  function bit seen(int kind, longint at);
    return events.exists(event_key(kind, at));
  endfunction

  function int live_count(bit loads);
    int count = 0;
    foreach (core.rob[i])
      if (loads ? core.rob[i].has_lq : core.rob[i].has_sq) count++;
    return count;
  endfunction

  // Latest squashed owner of a tag, or null
  function wd_tb_uop squashed_owner(int tag);
    wd_tb_uop owner = null;
    foreach (core.recent_squashed[i])
      if (int'(core.recent_squashed[i].dec.rob_tag) == tag) owner = core.recent_squashed[i];
    return owner;
  endfunction

  function string kill_text(wd_tb_uop uop);
    return $sformatf("%s in cycle %0d (%0d cycles ago)", flush_cycles.size() > 0 &&
                     flush_cycles[$] == uop.squash_cycle ? "flush" : "recovery",
                     uop.squash_cycle, cycle - uop.squash_cycle);
  endfunction

  // Outputs that name a uop must not name one squashed in an earlier cycle,
  // and a tag given again after a recovery must not carry the old load's
  // result or replay: a live owner decoded too recently cannot have one.
  function void check_killed_outputs();
    wd_result_t [NUM_RESULTS-1:0] result = vif.lsu_core_result;
    foreach (result[p]) begin
      wd_tb_uop live;
      wd_tb_uop old;
      if (!result[p].valid) continue;
      live = core.find_live(int'(result[p].rob_tag));
      old = squashed_owner(int'(result[p].rob_tag));
      if (live == null && old != null && old.squash_cycle <= cycle)
        log.error("killed result", $sformatf("port %0d gave a result for tag %0d in cycle %0d, but its uop was squashed by the %s: %s",
                                             p, result[p].rob_tag, cycle, kill_text(old), old.describe()));
      else if (live != null && live.d_cycle >= 0 && cycle < live.d_cycle + 6)
        log.error("killed result", $sformatf("port %0d result for tag %0d in cycle %0d, only D+%0d of its live load, so it is the squashed load's: %s",
                                             p, result[p].rob_tag, cycle, cycle - live.d_cycle,
                                             old != null ? old.describe() : "no squashed owner seen"));
    end
    if (vif.lsu_core_replay.valid) begin
      int       tag = int'(vif.lsu_core_replay.rob_tag);
      wd_tb_uop live = core.find_live(tag);
      wd_tb_uop old = squashed_owner(tag);
      if (live == null && old != null && old.squash_cycle < cycle && core.commit_cycle_by_tag[tag] < 0)
        log.error("killed replay", $sformatf("replay of tag %0d shown in cycle %0d, after its load was squashed by the %s: %s",
                                             tag, cycle, kill_text(old), old.describe()));
      else if (live != null && live.d_cycle >= 0 && cycle < live.d_cycle + 5)
        log.error("killed replay", $sformatf("replay of tag %0d shown in cycle %0d, D+%0d of its live load, before any load can be marked, so it is the squashed load's (%s)",
                                             tag, cycle, cycle - live.d_cycle,
                                             old != null ? old.describe() : "no squashed owner seen"));
    end
    if (vif.lsu_core_st_done.valid) begin
      int       tag = int'(vif.lsu_core_st_done.rob_tag);
      wd_tb_uop live = core.find_live(tag);
      wd_tb_uop old = squashed_owner(tag);
      if (live == null && old != null && old.squash_cycle <= cycle)
        log.error("killed store", $sformatf("store completion for tag %0d in cycle %0d, but its uop was squashed by the %s: %s",
                                            tag, cycle, kill_text(old), old.describe()));
      else if (live != null && live.d_cycle >= 0 && live.dec.op != OP_FENCE && cycle < live.d_cycle + 6)
        log.error("killed store", $sformatf("store completion for tag %0d in cycle %0d, D+%0d of its live store, so it is the squashed store's",
                                            tag, cycle, cycle - live.d_cycle));
    end
  endfunction

  // Queues allocate in order: the first entry after a recovery follows the
  // youngest entry older than the branch, and after a flush the youngest
  // committed entry
  function int queue_tail(bit loads, wd_tb_uop branch);
    for (int i = core.rob.size() - 1; i >= 0; i--) begin
      wd_tb_uop uop = core.rob[i];
      if (branch != null && uop.seq > branch.seq) continue;
      if (loads && uop.has_lq) return (uop.lq_idx + 1) % LQ_ENTRIES;
      if (!loads && uop.has_sq) return (uop.sq_idx + 1) % SQ_ENTRIES;
    end
    for (int i = core.recent_committed.size() - 1; i >= 0; i--) begin
      wd_tb_uop uop = core.recent_committed[i];
      if (loads && uop.has_lq) return (uop.lq_idx + 1) % LQ_ENTRIES;
      if (!loads && uop.has_sq) return (uop.sq_idx + 1) % SQ_ENTRIES;
    end
    return -1;
  endfunction

  function void check_allocation();
    wd_alloc_t [DEC_WIDTH-1:0] alloc = vif.lsu_core_alloc_d;
    int loads = 0;
    int stores = 0;
    if (vif.core_lsu_recover.valid || vif.core_lsu_flush.valid) begin
      wd_tb_uop branch = vif.core_lsu_recover.valid ? core.recover_branch : null;
      next_lq = queue_tail(1, branch);
      next_sq = queue_tail(0, branch);
      lq_reset_cycle = cycle;
      sq_reset_cycle = cycle;
    end
    if (!(vif.core_lsu_dec_valid_d && vif.lsu_core_dec_ready_d)) return;
    foreach (core.presented[i]) begin
      wd_tb_uop uop = core.presented[i];
      if (uop.is_load() && alloc[i].ld_valid) begin
        int index = int'(alloc[i].lq_idx);
        loads++;
        if (next_lq >= 0 && index != next_lq)
          log.error("alloc order", $sformatf("slot %0d load got LQ %0d in cycle %0d, expected %0d (%0d cycles after the last recovery or flush): %s",
                                             i, index, cycle, next_lq, cycle - lq_reset_cycle, uop.describe()));
        else if (next_lq >= 0 && cycle - lq_reset_cycle <= 2)
          alloc_checked_after[0][cycle - lq_reset_cycle]++;
        next_lq = (index + 1) % LQ_ENTRIES;
      end
      if (uop.is_sq() && alloc[i].st_valid) begin
        int index = int'(alloc[i].sq_idx);
        stores++;
        if (next_sq >= 0 && index != next_sq)
          log.error("alloc order", $sformatf("slot %0d store got SQ %0d in cycle %0d, expected %0d (%0d cycles after the last recovery or flush): %s",
                                             i, index, cycle, next_sq, cycle - sq_reset_cycle, uop.describe()));
        else if (next_sq >= 0 && cycle - sq_reset_cycle <= 2)
          alloc_checked_after[1][cycle - sq_reset_cycle]++;
        next_sq = (index + 1) % SQ_ENTRIES;
      end
    end
    if (loads > 0) note(EV_ALLOC_LD, cycle);
    if (stores > 0) note(EV_ALLOC_ST, cycle);
    if (loads > 0 && live_count(1) + loads == LQ_ENTRIES) note(EV_LQ_FULL, cycle);
    if (stores > 0 && live_count(0) + stores == SQ_ENTRIES) note(EV_SQ_FULL, cycle);
  endfunction

  // Squashed uops, by the stage their kill met: allocation, claim (D+4),
  // early result (D+6), back-end result (I+4) and store issue
  function void count_killed(bit flush);
    foreach (core.squashed_now[i]) begin
      wd_tb_uop uop = core.squashed_now[i];
      if (uop.d_cycle < 0) continue;
      if (uop.has_lq || uop.has_sq) kill_at(flush, EV_KILL_ALLOC, uop.d_cycle);
      if (uop.is_load()) begin
        kill_at(flush, EV_KILL_D4, uop.d_cycle + 4);
        if (stack_cache && uop.dec.rs1 inside {5'd2, 5'd8} && !(uop.claim_seen && !uop.claimed))
          kill_at(flush, EV_KILL_D6, uop.d_cycle + 6);
        if (uop.issued) kill_at(flush, EV_KILL_I4, uop.issue_cycle + 4);
      end
      if (uop.has_address() && uop.issued) kill_at(flush, EV_KILL_STORE, uop.issue_cycle);
    end
  endfunction

  function void kill_at(bit flush, int kind, longint at);
    longint position = cycle - at;
    longint key = event_key(kind, cycle) * 8 + position + 2;
    if (position < -2 || position > 2) return;
    if (!killed_seen.exists(key)) begin
      killed_seen[key] = 1;
      kill_count[flush][kind][int'(position) + 2]++;
    end
  endfunction

  virtual function void observe();
    super.observe();
    if (!rec_watch) return;
    check_killed_outputs();
    check_allocation();

    if (vif.core_lsu_recover.valid) begin
      wd_tb_uop branch = core.recover_branch;
      recover_cycles.push_back(cycle);
      if (cycle - last_recovery <= 2) back_to_back[cycle - last_recovery]++;
      last_recovery = cycle;
      if (branch != null && branch.committed) in_own_cycle++;
      if (vif.core_lsu_commit.ld_count != 0 || vif.core_lsu_commit.st_count != 0)
        commit_with_recovery++;
      count_killed(0);
      if (steering && branch == steered && flush_gap_armed > 0) flush_due = cycle + flush_gap_armed;
      if (steering && branch == steered && goals.size() > 0) begin
        judge_due = cycle + 2;
        judged_recovery = cycle;
      end
      // Pages of misses this recovery killed, for the walk count below
      foreach (core.squashed_now[i])
        if (core.squashed_now[i].is_load() && core.squashed_now[i].issued) begin
          logic [35:0] vpn = 36'(core.squashed_now[i].base_value() +
                                 {{32{core.squashed_now[i].dec.imm[31]}}, core.squashed_now[i].dec.imm} >> 12);
          killed_vpns[vpn] = 1;
        end
    end
    if (vif.core_lsu_flush.valid) begin
      flush_cycles.push_back(cycle);
      if (cycle - last_recovery <= 2) flush_after[cycle - last_recovery]++;
      count_killed(1);
    end

    foreach (vif.lsu_core_claim_d4[i])
      if (vif.lsu_core_claim_d4[i].valid && vif.lsu_core_claim_d4[i].claimed) note(EV_CLAIM, cycle);
    foreach (vif.lsu_core_result[p]) if (vif.lsu_core_result[p].valid) note(EV_RESULT, cycle);
    if (vif.lsu_core_replay.valid) note(EV_REPLAY, cycle);
    if (vif.l2_lsu_snp.valid && vif.lsu_l2_snp_ready && vif.l2_lsu_snp.op == SNP_INV)
      note(EV_SNOOP_INV, cycle);
    if (vif.core_lsu_commit.ld_count != 0 || vif.core_lsu_commit.st_count != 0) note(EV_COMMIT, cycle);
    if (vif.core_lsu_st_issue.valid && vif.lsu_core_st_issue_ready) note(EV_STORE_ISSUE, cycle);
    if (vif.lsu_ptw_req.valid && vif.ptw_lsu_req_ready) begin
      note(EV_WALK, cycle);
      // A walk started within 2 cycles after a recovery for a page that only
      // killed loads wanted is counted; the specification allows it
      if (cycle - last_recovery <= 2 && killed_vpns.exists(vif.lsu_ptw_req.vpn)) begin
        bit wanted = 0;
        foreach (core.rob[i])
          if (core.rob[i].is_load() && core.rob[i].issued &&
              36'(core.rob[i].base_value() + {{32{core.rob[i].dec.imm[31]}}, core.rob[i].dec.imm} >> 12) ==
              vif.lsu_ptw_req.vpn) wanted = 1;
        if (!wanted) killed_walks++;
      end
    end
    if (cycle - last_recovery > 2) killed_vpns.delete();

    if (steering) steer();
  endfunction

  // --------------------------------------------------------------------------
  // Scheduler
  // --------------------------------------------------------------------------

  // Every mispredicted branch is held until its plan's trigger is seen, and
  // the recovery is then placed a set number of cycles after the trigger
  function void steer();
    wd_tb_uop inner = null;
    longint   at = -1;
    bit       absent = 0;

    // Forced flush after a recovery, from the oldest uncommitted uop
    if (flush_due == cycle + 1) begin
      if (core.rob.size() > 0 && !core.rob[0].granted && !core.grant_pending && !core.sfence_open &&
          !core.rob[0].wrong_path && !core.flush_now) begin
        core.flush_now = 1;
        forced_flushes++;
      end
      flush_due = -1;
    end

    // Directed snoops, presented in the next cycle
    for (int i = snoop_at.size() - 1; i >= 0; i--) begin
      if (snoop_at[i] > cycle + 1) continue;
      if (l2.snoopable(snoop_lines[i])) begin
        l2.inject_snoop(snoop_lines[i], SNP_INV);
        snoops_sent++;
      end
      snoop_at.delete(i);
      snoop_lines.delete(i);
    end

    foreach (core.rob[i]) begin
      wd_tb_uop uop = core.rob[i];
      if (!uop.mispredict || uop.resolved || uop.squashed) continue;
      if (uop.exec_cycle < 0) uop.exec_cycle = HOLD;
    end
    if (steered != null && (steered.squashed || steered.resolved)) steered = null;
    if (steered == null) begin
      foreach (core.rob[i])
        if (core.rob[i].mispredict && !core.rob[i].resolved && core.rob[i].exec_cycle == HOLD) begin
          steered = core.rob[i];
          break;
        end
      if (steered == null) return;

      // With goals set, the last entry is judged once its positions after
      // the recovery are seen
      if (judge_due >= 0) begin
        if (cycle < judge_due) begin
          steered = null;
          return;
        end
        judge_attempt();
        judge_due = -1;
      end
      if (repeat_entry) begin
        attempts++;
        retries++;
      end else begin
        current = plan[plan_next % plan.size()];
        plan_next++;
        attempts = 1;
      end
      kill_before = kill_snapshot(current);
      steer_start = cycle;
      scheduled = 0;
      flush_gap_armed = current.flush_gap;
      if (current.trigger == TRIG_SNOOP) begin
        logic [37:0] line;
        // The snoop is presented from 2 cycles after to 2 cycles before the recovery
        at = cycle + 5;
        if (snoop_line(line)) begin
          snoop_at.push_back(at + 2 - current.delay);
          snoop_lines.push_back(line);
        end
      end
    end
    if (scheduled) return;

    if (at < 0) case (current.trigger)
      TRIG_DECODE_LOAD, TRIG_DECODE_STORE:
        if (vif.core_lsu_dec_valid_d && vif.lsu_core_dec_ready_d)
          foreach (core.presented[i])
            if (current.trigger == TRIG_DECODE_LOAD ? core.presented[i].is_load() :
                core.presented[i].is_sq()) at = cycle + current.delay;
      TRIG_ISSUE_LOAD:
        foreach (core.load_port[p])
          if (core.load_port[p] != null && vif.core_lsu_ld_issue[p].valid &&
              vif.lsu_core_ld_issue_ready[p] && core.load_port[p].seq > steered.seq)
            at = cycle + current.delay;
      TRIG_ISSUE_STORE:
        if (vif.core_lsu_st_issue.valid && vif.lsu_core_st_issue_ready) at = cycle + current.delay;
      TRIG_CLAIM:
        foreach (vif.lsu_core_claim_d4[i])
          if (vif.lsu_core_claim_d4[i].valid && vif.lsu_core_claim_d4[i].claimed)
            at = cycle + current.delay;
      TRIG_REPLAY:
        if (vif.lsu_core_replay.valid) at = cycle + current.delay;
      TRIG_WALK:
        if (vif.lsu_ptw_req.valid && vif.ptw_lsu_req_ready) at = cycle + current.delay;
      TRIG_HEAD:
        if (core.rob.size() > 0 && core.rob[0] == steered) at = cycle + current.delay;
      TRIG_FULL:
        if (seen(EV_LQ_FULL, cycle) || seen(EV_SQ_FULL, cycle)) at = cycle + current.delay;
      // An older store waiting for a slow source issues in the cycle that
      // source writes back, so the recovery is set 2 before to 2 after it
      TRIG_SLOW_STORE: begin
        foreach (core.rob[i]) begin
          wd_tb_uop store = core.rob[i];
          if (store.seq > steered.seq || !store.has_address() || store.issued) continue;
          if (store.src2 != null && !store.src2.done && store.src2.wb_at >= 0)
            at = store.src2.wb_at + current.delay - 2;
        end
        // Rounds without a slow store release the branch at once
        if (at < 0) begin
          absent = 1;
          at = cycle + 1;
        end
      end
      TRIG_INNER:
        foreach (core.rob[i])
          if (core.rob[i].mispredict && core.rob[i].seq > steered.seq && !core.rob[i].resolved &&
              core.rob[i].d_cycle < cycle) at = cycle + current.delay;
      default: ;
    endcase
    if (at >= 0 && !absent) fired[current.trigger]++;
    else if (cycle - steer_start > 60) begin
      timeouts++;
      at = cycle + 1;
    end
    if (at < 0) return;

    if (at < steered.d_cycle + 7) at = steered.d_cycle + 7;
    if (at <= cycle) at = cycle + 1;
    foreach (core.rob[i])
      if (core.rob[i].mispredict && core.rob[i].seq > steered.seq && !core.rob[i].resolved)
        inner = core.rob[i];
    if (inner != null && current.gap > 0) begin
      longint inner_at = at < inner.d_cycle + 7 ? inner.d_cycle + 7 : at;
      inner.exec_cycle = inner_at;
      steered.exec_cycle = inner_at + current.gap;
    end else steered.exec_cycle = at;
    scheduled = 1;
  endfunction

  // Event kind and position an entry places its recovery at, if it has one
  function bit aim_of(wd_tb_steer_t entry, output int kind, output int position);
    position = entry.delay;
    case (entry.trigger)
      TRIG_DECODE_LOAD:  kind = EV_ALLOC_LD;
      TRIG_DECODE_STORE: kind = EV_ALLOC_ST;
      TRIG_ISSUE_LOAD: begin
        kind = EV_KILL_I4;
        position = entry.delay - 4;
      end
      TRIG_ISSUE_STORE:  kind = EV_STORE_ISSUE;
      TRIG_CLAIM:        kind = EV_CLAIM;
      TRIG_SNOOP: begin
        kind = EV_SNOOP_INV;
        position = entry.delay - 2;
      end
      TRIG_REPLAY:       kind = EV_REPLAY;
      TRIG_WALK:         kind = EV_WALK;
      TRIG_SLOW_STORE: begin
        kind = EV_STORE_ISSUE;
        position = entry.delay - 2;
      end
      default: begin
        kind = -1;
        return 0;
      end
    endcase
    return position >= -2 && position <= 2;
  endfunction

  function int kill_snapshot(wd_tb_steer_t entry);
    int kind;
    int position;
    if (!aim_of(entry, kind, position) || kind < EV_KILL_ALLOC) return 0;
    return kill_count[0][kind][position + 2];
  endfunction

  // A goal at the position that its count has not met yet
  function bit goal_short(int kind, int position);
    int counts[5];
    foreach (goals[i])
      if (goals[i].kind == kind && position >= goals[i].first && position <= goals[i].last) begin
        positions(0, kind, counts);
        if (counts[position + 2] < goals[i].low) return 1;
      end
    return 0;
  endfunction

  // The position of the last recovery depends on the timing of fills,
  // snoop answers and replays. An entry whose recovery missed a position
  // that is still short is tried again on the next branch, with its own
  // trigger on fresh stimulus, up to RETRY_LIMIT attempts.
  function void judge_attempt();
    int kind;
    int position;
    bit reached;
    repeat_entry = 0;
    if (!aim_of(current, kind, position)) return;
    if (kind >= EV_KILL_ALLOC) reached = kill_count[0][kind][position + 2] > kill_before;
    else reached = seen(kind, judged_recovery - longint'(position));
    if (reached || !goal_short(kind, position)) return;
    if (attempts < RETRY_LIMIT) repeat_entry = 1;
    else misses_left_short++;
  endfunction

  function void add_goal(int kind, int low, int first = -2, int last = 2);
    goals.push_back('{kind: kind, low: low, first: first, last: last});
  endfunction

  function void expect_goals();
    foreach (goals[i]) expect_positions(0, goals[i].kind, goals[i].low, goals[i].first, goals[i].last);
  endfunction

  // A line of a performed load still in flight, or any line the L1 holds
  function bit snoop_line(output logic [37:0] line);
    logic [37:0] lines[$];
    foreach (core.rob[i]) begin
      logic [63:0] paddr;
      wd_tb_uop    uop = core.rob[i];
      if (!uop.is_load() || !uop.result_seen || uop.wrong_path) continue;
      if (!wd_tb_ptw::translate(uop.insn.address, paddr)) continue;
      if (l2.holds.exists(paddr[43:6]) && l2.snoopable(paddr[43:6])) lines.push_back(paddr[43:6]);
    end
    if (lines.size() == 0)
      foreach (l2.holds[held]) if (l2.holds[held] != MESI_I && l2.snoopable(held)) lines.push_back(held);
    if (lines.size() == 0) return 0;
    line = lines[$urandom_range(lines.size() - 1)];
    return 1;
  endfunction

  function void add_plan(int trigger, int delay_low, int delay_high, int gap = 0, int flush_gap = 0);
    for (int delay = delay_low; delay <= delay_high; delay++)
      plan.push_back('{trigger: trigger, delay: delay, gap: gap, flush_gap: flush_gap});
  endfunction

  // --------------------------------------------------------------------------
  // Report
  // --------------------------------------------------------------------------

  // Recoveries (or flushes) with at least one event of the kind at each
  // position, position = recovery cycle - event cycle
  function void positions(bit flush, int kind, output int counts[5]);
    longint cycles[$] = flush ? flush_cycles : recover_cycles;
    counts = '{default: 0};
    if (kind >= EV_KILL_ALLOC) begin
      foreach (counts[i]) counts[i] = kill_count[flush][kind][i];
      return;
    end
    foreach (cycles[r])
      for (int position = -2; position <= 2; position++)
        if (seen(kind, cycles[r] - position)) counts[position + 2]++;
  endfunction

  function void report_positions(string test);
    int counts[5];
    $display("measure: %s: %0d recoveries, %0d flushes (%0d forced after a recovery); position is recovery or flush cycle minus event cycle",
             test, recover_cycles.size(), flush_cycles.size(), forced_flushes);
    for (int flush = 0; flush < 2; flush++)
      for (int kind = 0; kind < EV_KINDS; kind++) begin
        positions(flush, kind, counts);
        $display("measure:   %-8s %-19s -2:%-5d -1:%-5d 0:%-5d +1:%-5d +2:%-5d", flush ? "flush" : "recovery",
                 event_names[kind], counts[0], counts[1], counts[2], counts[3], counts[4]);
      end
    $display("measure: back-to-back recoveries 1 apart %0d, 2 apart %0d; flush 1 after a recovery %0d, 2 after %0d",
             back_to_back[1], back_to_back[2], flush_after[1], flush_after[2]);
    $display("measure: branch committed in its own recovery cycle %0d; recoveries with a memory commit in the same cycle %0d",
             in_own_cycle, commit_with_recovery);
    $display("measure: allocations checked in order 0/1/2 cycles after a recovery or flush: loads %0d/%0d/%0d, stores %0d/%0d/%0d",
             alloc_checked_after[0][0], alloc_checked_after[0][1], alloc_checked_after[0][2],
             alloc_checked_after[1][0], alloc_checked_after[1][1], alloc_checked_after[1][2]);
    $display("measure: triggers fired: decode-load %0d decode-store %0d issue-load %0d issue-store %0d claim %0d snoop %0d replay %0d walk %0d head %0d full %0d slow-store %0d inner %0d; timeouts %0d; directed snoops %0d",
             fired[0], fired[1], fired[2], fired[3], fired[4], fired[5], fired[6], fired[7], fired[8],
             fired[9], fired[10], fired[11], timeouts, snoops_sent);
    $display("measure: walks started within 2 cycles of a recovery for a page only killed loads wanted: %0d",
             killed_walks);
    if (goals.size() > 0)
      $display("measure: plan entries tried again after a missed position %0d, given up while short %0d",
               retries, misses_left_short);
  endfunction

  // Every listed position must be hit at least low times
  function void expect_positions(bit flush, int kind, int low, int first = -2, int last = 2);
    int counts[5];
    positions(flush, kind, counts);
    for (int position = first; position <= last; position++)
      expect_at_least($sformatf("coverage: %s at %s position %0d", flush ? "flushes" : "recoveries",
                                event_names[kind], position), counts[position + 2], low);
  endfunction

  // --------------------------------------------------------------------------
  // Programs
  // --------------------------------------------------------------------------

  // Cold pages for wrong-path DTLB misses, away from the other tests' windows
  static function logic [63:0] cold_page(int index);
    return wd_tb_ptw::RAM_VA + 64'h0006_0000 + 64'(4096 * (index % 64));
  endfunction

  // A wrong path of stack and heap loads and stores, pointer chases and
  // loads from cold pages. Its stores write stack and heap words that the
  // correct path reads after the recovery, so a killed store that drains or
  // forwards changes a checked load.
  function void wrong_path_mix(wd_tb_gen gen, int branch, int round, int length, int inner = -1);
    wd_tb_gen wrong = new("wrong");
    wrong.regs = gen.regs;
    wrong.pc = gen.pc;
    for (int i = 0; i < length; i++) begin
      int slot = (i + round) % 8;
      if (i == inner) begin
        gen.trace.inner_mispredict[branch] = wrong.trace.insns.size();
        void'(wrong.branch());
        continue;
      end
      // Loads of words no store in flight writes come first, so that
      // they can be claimed, and the stores come last
      if (i < length - 5) case (i % 6)
        0, 3:    void'(wrong.load(16 + i % 4, 2, -8 * (slot + 9)));
        1:       void'(wrong.load(17, 20, 8 * ((i + 3 * round) % 32)));
        2:       void'(wrong.load(18, 17, 0));
        4:       begin
          void'(wrong.load_address(21, cold_page(round * 3 + i)));
          void'(wrong.alu("or", 22, 21, 21));
          void'(wrong.load(19, 22, 8 * (i % 8)));
        end
        default: void'(wrong.load(16, 8, -8 * (slot + 9)));
      endcase
      else case (i % 3)
        0:       void'(wrong.store(12, 2, -8 * (slot + 1)));
        1:       void'(wrong.store(13, 20, 8 * ((i + 3 * round) % 32)));
        default: void'(wrong.store(14, 8, -8 * (slot + 1)));
      endcase
    end
    gen.trace.wrong_path[branch] = wrong.trace.insns;
  endfunction

  // Correct path around one mispredicted branch: loads and stores before it,
  // and after it loads of the words the wrong path wrote, a store and a load
  // of one word, and a load with an unknown base
  function int recovery_round(wd_tb_gen gen, int round, int wrong_length, int inner = -1);
    int branch;
    int slot = round % 8;
    void'(gen.store(10 + slot % 6, 2, -8 * (slot + 1)));
    void'(gen.load(16, 2, -8 * ((slot + 3) % 8 + 1)));
    void'(gen.load(17, 20, 8 * ((round * 5) % 32)));
    void'(gen.alu("or", 23, 20, 20));
    if (round % 2 == 1) begin
      void'(slow_copy(gen, 25, 11, 12 + round % 3));
      void'(gen.store(25, 2, -8 * ((slot + 6) % 8 + 1)));
    end
    branch = gen.branch();
    wrong_path_mix(gen, branch, round, wrong_length, inner);
    gen.trace.mispredict[branch] = round % 3;
    void'(gen.store(11, 2, -8 * ((slot + 5) % 8 + 1)));
    for (int i = 0; i < 2; i++) void'(gen.load(16 + i, 2, -8 * ((slot + i) % 8 + 1)));
    void'(gen.store(15, 2, -8 * ((slot + 7) % 8 + 1)));
    void'(gen.load(18, 2, -8 * ((slot + 2) % 8 + 1)));
    void'(gen.load(17, 20, 8 * ((round + 3) % 32)));
    void'(gen.load(19, 2, -8 * ((slot + 3) % 8 + 1)));
    void'(gen.load(18, 2, -8 * ((slot + 5) % 8 + 1)));
    void'(gen.load(19, 23, 8 * ((3 * round + 1) % 32)));
    void'(gen.load(16, 8, -8 * ((slot + 2) % 8 + 1)));
    void'(gen.alu("add", 24, 16, 17));
    return branch;
  endfunction

  function void setup_program(wd_tb_gen gen);
    gen.setup();
    void'(gen.load_address(20, wd_tb_gen::HEAP + 64'h1000));
    // Warm the stack and heap lines the rounds use
    for (int i = 0; i < 8; i++) void'(gen.load(16, 2, -8 * (i + 1)));
    for (int i = 0; i < 4; i++) void'(gen.load(17, 20, 64 * i));
  endfunction

  task start_run(wd_tb_gen gen);
    start_block();
    busy_system(0);
    load_program(gen.trace);
    core.bubble_pct = 0;
    clear_monitor();
    rec_watch = 1;
    steering = 1;
  endtask

  task end_run(string test);
    run_program(300000);
    steering = 0;
    rec_watch = 0;
    report_positions(test);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  // Recoveries placed 2 cycles before to 2 cycles after each event kind,
  // with flushes after some of them and snoops in flight
  task test_recovery_positions();
    wd_tb_gen gen = new("recovery_positions");
    watchdog = 1000000;
    setup_program(gen);
    for (int round = 0; round < 160; round++) void'(recovery_round(gen, round, 18));
    plan.delete();
    add_plan(TRIG_DECODE_LOAD, 1, 8);
    add_plan(TRIG_DECODE_STORE, 1, 3, 0, 1);
    add_plan(TRIG_ISSUE_LOAD, 2, 6);
    add_plan(TRIG_ISSUE_STORE, 1, 2, 0, 2);
    add_plan(TRIG_CLAIM, 1, 4);
    add_plan(TRIG_SNOOP, 0, 4);
    add_plan(TRIG_REPLAY, 1, 2);
    add_plan(TRIG_WALK, 1, 3);
    add_plan(TRIG_HEAD, 1, 1, 0, 1);
    add_plan(TRIG_DECODE_LOAD, 1, 2, 0, 2);
    add_plan(TRIG_SLOW_STORE, 0, 4);
    goals.delete();
    add_goal(EV_ALLOC_LD, 10, -2, -1);
    add_goal(EV_ALLOC_LD, 10, 1, 2);
    add_goal(EV_ALLOC_ST, 5, -2, -1);
    add_goal(EV_ALLOC_ST, 5, 1, 2);
    add_goal(EV_KILL_ALLOC, 10, 1, 2);
    add_goal(EV_KILL_D4, 5);
    add_goal(EV_KILL_I4, 3);
    if (stack_cache && fed) add_goal(EV_KILL_D6, 3);
    if (fed) add_goal(EV_CLAIM, 3, 1, 2);
    add_goal(EV_SNOOP_INV, 3);
    add_goal(EV_COMMIT, 10);
    add_goal(EV_STORE_ISSUE, 2);
    add_goal(EV_RESULT, 10);
    add_goal(EV_REPLAY, 3);
    add_goal(EV_WALK, 1, 1, 2);
    start_run(gen);
    core.issue_delay_pct = 5;
    l2.snoop_pct = 8;
    end_run("recovery_positions");

    expect_at_least("recoveries", recover_cycles.size(), 150);
    expect_goals();
    expect_at_least("flushes 1 cycle after a recovery", flush_after[1], 3);
    expect_at_least("flushes 2 cycles after a recovery", flush_after[2], 3);
    expect_at_least("loads allocated in the cycle after a recovery or flush, order checked",
                    alloc_checked_after[0][1], 20);
    expect_at_least("stores allocated in the cycle after a recovery or flush, order checked",
                    alloc_checked_after[1][1], 10);
    finish_counters();
  endtask

  // The load queue or the store queue is filled by a wrong path behind a
  // uop that holds commit, and the recovery lands 1 to 3 cycles after the
  // allocation that filled it; the correct path allocates right after
  task test_recovery_full_queues();
    wd_tb_gen gen = new("recovery_full_queues");
    watchdog = 1000000;
    setup_program(gen);
    for (int round = 0; round < 36; round++) begin
      wd_tb_gen wrong = new("wrong");
      int       branch;
      bit       loads = round % 2 == 0;
      void'(hold_commit(gen, 160));
      void'(gen.load(16, 2, -8 * (round % 8 + 1)));
      void'(gen.store(10 + round % 6, 2, -8 * ((round + 4) % 8 + 1)));
      branch = gen.branch();
      wrong.regs = gen.regs;
      wrong.pc = gen.pc;
      for (int i = 0; i < 76; i++) begin
        if (loads) begin
          if (i % 4 == 3) void'(wrong.load(17, 20, 8 * (i % 32)));
          else void'(wrong.load(16 + i % 3, 2, -8 * (i % 8 + 1)));
        end else begin
          if (i % 4 == 3) void'(wrong.store(12, 20, 8 * (i % 32)));
          else void'(wrong.store(13 + i % 2, 2, -8 * (i % 8 + 1)));
        end
      end
      gen.trace.wrong_path[branch] = wrong.trace.insns;
      gen.trace.mispredict[branch] = 0;
      void'(gen.store(11, 2, -8 * (round % 8 + 1)));
      for (int i = 0; i < 8; i++) void'(gen.load(16 + i % 4, 2, -8 * (i + 1)));
      void'(gen.load(18, 2, -8 * (round % 8 + 1)));
      for (int i = 0; i < 4; i++) void'(gen.load(17, 20, 8 * ((i + round) % 32)));
    end
    plan.delete();
    // Five entries against two queue kinds, so that both meet every delay
    add_plan(TRIG_FULL, 1, 2);
    add_plan(TRIG_FULL, 1, 3);
    start_run(gen);
    core.rob_limit = 200;
    l2.snoop_pct = 4;
    end_run("recovery_full_queues");

    expect_at_least("recoveries", recover_cycles.size(), 36);
    expect_at_least("full-queue trigger fired", fired[TRIG_FULL], 30);
    expect_positions(0, EV_LQ_FULL, 3, 1, 2);
    expect_positions(0, EV_SQ_FULL, 3, 1, 2);
    expect_positions(0, EV_ALLOC_LD, 10, -2, -1);
    expect_positions(0, EV_ALLOC_ST, 5, -1, -1);
    expect_at_least("loads allocated in the cycle after a recovery, order checked",
                    alloc_checked_after[0][1], 20);
    expect_at_least("stores allocated in the cycle after a recovery, order checked",
                    alloc_checked_after[1][1], 10);
    finish_counters();
  endtask

  // Back-to-back recoveries (a wrong-path branch, then the branch it sits
  // behind), recoveries whose branch commits in its own recovery cycle, and
  // flushes 1 and 2 cycles after a recovery
  task test_recovery_sequences();
    wd_tb_gen gen = new("recovery_sequences");
    watchdog = 1000000;
    setup_program(gen);
    for (int round = 0; round < 120; round++)
      void'(recovery_round(gen, round, 14, 4 + round % 5));
    plan.delete();
    add_plan(TRIG_INNER, 1, 3, 1);
    add_plan(TRIG_INNER, 1, 3, 2);
    add_plan(TRIG_HEAD, 1, 2);
    add_plan(TRIG_INNER, 1, 2, 1, 1);
    add_plan(TRIG_HEAD, 1, 1, 0, 2);
    add_plan(TRIG_INNER, 1, 2, 2, 2);
    add_plan(TRIG_DECODE_LOAD, 2, 3, 0, 1);
    start_run(gen);
    core.commit_min = 1;
    l2.snoop_pct = 6;
    end_run("recovery_sequences");

    expect_at_least("recoveries", recover_cycles.size(), 150);
    expect_at_least("back-to-back recoveries 1 cycle apart", back_to_back[1], 10);
    expect_at_least("back-to-back recoveries 2 cycles apart", back_to_back[2], 10);
    expect_at_least("branches committed in their own recovery cycle", in_own_cycle, 10);
    expect_at_least("flushes 1 cycle after a recovery", flush_after[1], 5);
    expect_at_least("flushes 2 cycles after a recovery", flush_after[2], 5);
    expect_positions(0, EV_KILL_ALLOC, 5, 1, 2);
    expect_positions(0, EV_ALLOC_LD, 10, -2, -1);
    finish_counters();
  endtask

endclass
