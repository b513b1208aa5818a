// ============================================================================
// wd_tb_killmeet.svh  Recoveries and flushes meeting starts, stores, claims, walks
// ============================================================================

// One directed round and what the ports showed of it
class wd_tb_meet_round;

  int          kind;
  int          klass;
  int          position;
  int          number;
  int          first;
  int          anchor = -1;
  int          branch = -1;
  int          target = -1;
  bit          target_wrong;
  int          older[$];
  int          between[$];
  int          younger[$];
  int          control[$];
  logic [37:0] line;
  logic [35:0] page;

  bit          planned;
  bit          present_store;
  longint      kill_at = -1;
  longint      flush_at = -1;
  longint      snoop_at = -1;
  longint      killed = -1;
  longint      anchor_cycle = -1;
  longint      rise = -1;
  longint      grant = -1;
  longint      issue = -1;
  longint      hook_issue = -1;
  longint      snoop_accepted = -1;
  longint      snoop_offered = -1;
  int          result_port = -1;
  longint      result_cycle = -1;
  bit          finished;

  // First decoded uops, kept across a replay that decodes them again
  wd_tb_uop    first_target;
  wd_tb_uop    first_younger;
  longint      target_commit = -1;
  wd_tb_uop    first_between[$];

endclass

class wd_tb_killmeet extends wd_tb_atomic;

  // Round kinds
  localparam int START_YOUNGER  = 0;
  localparam int START_OLDER    = 1;
  localparam int START_FLUSH    = 2;
  localparam int START_COMMIT   = 3;
  localparam int STORE_SQUASHED = 4;
  localparam int STORE_KEPT     = 5;
  localparam int CLAIM_SNOOP    = 6;
  localparam int DTLB_RECOVER   = 7;
  localparam int DTLB_FLUSH     = 8;

  // Uops that need an ordered start
  localparam int ORD_AMO      = 0;
  localparam int ORD_LR       = 1;
  localparam int ORD_SC       = 2;
  localparam int ORD_NC_LOAD  = 3;
  localparam int ORD_NC_STORE = 4;
  localparam int ORD_CLASSES  = 5;

  string kind_names[9] = '{"start_younger", "start_older", "start_flush", "start_commit",
                           "store_squashed", "store_kept", "claim_snoop", "dtlb_recover",
                           "dtlb_flush"};
  string class_names[ORD_CLASSES] = '{"amo", "lr", "sc", "nc_load", "nc_store"};
  string amo_names[4] = '{"amoadd", "amoswap", "amoxor", "amomaxu"};

  // Rounds and the uops decoded for them
  bit              meet_watch;
  wd_tb_meet_round rounds[$];
  int              round_next;
  wd_tb_meet_round round;
  wd_tb_uop        latest[int];
  wd_tb_uop        wrong_latest[int];
  int              rise_delay[ORD_CLASSES];

  // Positions reached, by kind, class and label
  int              hits[string];
  bit              wanted[string];

  // Start-request monitor
  bit              start_was;
  wd_tb_uop        start_owner;
  bit              grant_was;
  wd_tb_uop        grant_owner;
  longint          grant_cycle = -1;
  int              start_cycles;

  // Replay monitor
  wd_tb_uop        replay_prev;
  longint          replay_prev_cycle;
  wd_tb_uop        no_replay[$];
  wd_tb_uop        shown_uops[$];
  longint          shown_cycles[$];
  int              replay_cycles;

  // Counts of the checks that ran
  int              checked[string];

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "killmeet_start_recover": test_killmeet_start(0);
      "killmeet_start_flush":   test_killmeet_start(1);
      "killmeet_store_resolve": test_killmeet_store_resolve();
      "killmeet_claim_snoop":   test_killmeet_claim_snoop();
      "killmeet_dtlb_miss":     test_killmeet_dtlb_miss();
      default:                  super.dispatch(name);
    endcase
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================

  static function string signed_text(longint value);
    return value < 0 ? $sformatf("-%0d", -value) : $sformatf("+%0d", value);
  endfunction

  function void count(string what);
    if (checked.exists(what)) checked[what]++;
    else checked[what] = 1;
  endfunction

  function void hit(wd_tb_meet_round r, string label);
    string key = $sformatf("%s/%s/%s", kind_names[r.kind],
                           r.kind <= START_COMMIT ? class_names[r.klass] : "all", label);
    if (hits.exists(key)) hits[key]++;
    else hits[key] = 1;
  endfunction

  function void want(int kind, int klass, string label);
    wanted[$sformatf("%s/%s/%s", kind_names[kind], kind <= START_COMMIT ? class_names[klass] : "all",
                     label)] = 1;
  endfunction

  function bit needs_start(wd_tb_uop uop);
    logic [63:0] paddr;
    if (uop.dec.op inside {OP_AMO, OP_LR, OP_SC}) return 1;
    if (!(uop.dec.op inside {OP_LOAD, OP_STORE})) return 0;
    return wd_tb_ptw::translate(uop.insn.address, paddr) && !wd_tb_ptw::cacheable(paddr);
  endfunction

  // Latest decoded uop of a round member, or null
  function wd_tb_uop member(int index, bit wrong);
    if (index < 0) return null;
    if (wrong) return wrong_latest.exists(index) ? wrong_latest[index] : null;
    return latest.exists(index) ? latest[index] : null;
  endfunction

  function wd_tb_uop target_uop();
    return round == null ? null : member(round.target, round.target_wrong);
  endfunction

  function wd_tb_uop branch_uop();
    return round == null ? null : member(round.branch, 0);
  endfunction

  function wd_tb_uop anchor_uop();
    return round == null ? null : member(round.anchor, 0);
  endfunction

  function wd_tb_meet_round new_round(wd_tb_gen gen, int kind, int klass, int position, int number);
    wd_tb_meet_round r = new();
    r.kind = kind;
    r.klass = klass;
    r.position = position;
    r.number = number;
    r.first = gen.trace.insns.size();
    rounds.push_back(r);
    return r;
  endfunction

  // A recovery is placed by releasing the held branch in that cycle
  function void release_branch(wd_tb_uop branch, longint at);
    if (branch == null || branch.resolved || branch.squashed) return;
    branch.exec_cycle = at;
    round.kill_at = at;
  endfunction

  function void setup_meet(wd_tb_gen gen);
    gen.setup();
    for (logic [63:0] a = wd_tb_ptw::IO_VA; a < wd_tb_ptw::IO_VA + 64'h1000; a += 8) begin
      logic [63:0] value = {32'($urandom()), 32'($urandom())};
      gen.memory.write_word(a, value);
      gen.trace.initial_memory.write_word(a, value);
    end
    // Translations of the heap, stack and device pages, and the lines used
    void'(gen.load_address(24, wd_tb_ptw::IO_VA));
    void'(gen.load(17, 24, 0));
    void'(gen.addi(2, 2, -1024));
    void'(gen.addi(8, 2, 0));
    for (int i = 0; i < 16; i++) void'(gen.load(16, 2, 64 * i));
    void'(gen.load_address(20, wd_tb_gen::HEAP + 64'h800));
    for (int i = 0; i < 16; i++) void'(gen.load(16, 20, 64 * i));
    if (gen.regs[5] != 1) void'(gen.addi(5, 0, 1));
  endfunction

  // --------------------------------------------------------------------------
  // Run loop
  // --------------------------------------------------------------------------

  task start_meet(wd_tb_gen gen);
    start_block();
    busy_system(0);
    load_program(gen.trace);
    core.bubble_pct = 0;
    core.issue_delay_pct = 0;
    core.commit_min = 1;
    core.grant_delay_max = 0;
    l2.snoop_pct = 0;
    clear_monitor();
    rec_watch = 1;
    steering = 0;
    meet_watch = 1;
    round = null;
    round_next = 0;
    replay_prev = null;
    start_was = 0;
    grant_was = 0;
    foreach (rise_delay[i]) rise_delay[i] = 1;
  endtask

  task run_meet(longint limit);
    longint start = cycle;
    core.last_commit_cycle = cycle;
    while (!core.finished()) begin
      step();
      meet_cycle();
      if (cycle - start > limit) begin
        log.error("watchdog", $sformatf("trace not finished after %0d cycles", limit));
        break;
      end
      if (cycle - core.last_commit_cycle > stall_limit) begin
        log.error("watchdog", $sformatf("no commit for %0d cycles, oldest %s", stall_limit,
                                        core.rob.size() > 0 ? core.rob[0].describe() : "none"));
        break;
      end
    end
    repeat (50) begin
      step();
      meet_cycle();
    end
    if (round != null) finish_round(round);
    meet_watch = 0;
    rec_watch = 0;
  endtask

  // Every planned position must have been reached at least once
  function void report_meet(string test);

    foreach (hits[key]) $display("measure: %s position %s reached %0d times", test, key, hits[key]);
    foreach (checked[what]) $display("measure: %s check %s ran %0d times", test, what, checked[what]);
    $display("measure: %s: %0d rounds, %0d cycles with a start request, %0d with a replay shown",
             test, rounds.size(), start_cycles, replay_cycles);
    foreach (wanted[key])
      if (!hits.exists(key)) log.error("test", $sformatf("position %s was never reached", key));
  endfunction

  // ==========================================================================
  // Per-cycle planning, after the cycle's outputs were sampled
  // ==========================================================================

  function void meet_cycle();
    if (!meet_watch) return;
    if (core.by_cycle.exists(cycle))
      foreach (core.by_cycle[cycle][i]) note_decode(core.by_cycle[cycle][i]);
    if (round == null || round.finished) return;
    case (round.kind)
      START_YOUNGER, START_OLDER, START_FLUSH, START_COMMIT: plan_start();
      STORE_SQUASHED, STORE_KEPT:                           plan_store();
      CLAIM_SNOOP:                                          plan_claim();
      default:                                              plan_dtlb();
    endcase

    // A flush is raised from the oldest uncommitted uop, never after a grant
    if (round.flush_at == cycle + 1) begin
      if (core.rob.size() > 0 && !core.rob[0].granted && !core.sfence_open && !core.flush_now && !core.rob[0].wrong_path)
        core.flush_now = 1;
      round.flush_at = -1;
    end
  endfunction

  function void note_decode(wd_tb_uop uop);
    if (uop.wrong_path) begin
      if (round != null) wrong_latest[uop.wrong_pos] = uop;
      return;
    end
    // A branch decoded again after a flush resolves as the core model plans
    if (uop.mispredict && !latest.exists(uop.index)) uop.exec_cycle = HOLD;
    latest[uop.index] = uop;
    if (round_next < rounds.size() && uop.index >= rounds[round_next].first) begin
      if (round != null) finish_round(round);
      round = rounds[round_next++];
      wrong_latest.delete();
    end
  endfunction

  // ==========================================================================
  // Monitors, with the cycle's transfers settled
  // ==========================================================================

  virtual function void observe();
    super.observe();
    if (!meet_watch) return;
    watch_start();
    watch_replay();
    watch_round();
  endfunction

  // The start request names the oldest uncommitted uop, is held until the
  // grant or the squash, and is never shown for a squashed uop (Interface
  // Specification, section 3.6)
  function void watch_start();
    wd_start_req_t req = vif.lsu_core_start_req;
    wd_tb_uop      owner = null;
    bit            killed = 0;
    if (req.valid) begin
      int tag = int'(req.rob_tag);
      start_cycles++;
      foreach (core.squashed_now[i]) if (int'(core.squashed_now[i].dec.rob_tag) == tag) killed = 1;
      owner = core.find_live(tag);
      count("start request");
      if (killed)
        log.error("start", $sformatf("request for tag %0d in cycle %0d, in which the %s squashes its uop",
                                     tag, cycle, vif.core_lsu_flush.valid ? "flush" : "recovery"));
      else if (owner == null)
        log.error("start", $sformatf("request for tag %0d in cycle %0d names no uop decoded before this cycle%s",
                                     tag, cycle, core.squashed_text(tag)));
      else if (core.rob[0] != owner)
        log.error("start", $sformatf("request in cycle %0d for %s, which is not the oldest uncommitted uop",
                                     cycle, owner.describe()));
      else if (!needs_start(owner))
        log.error("start", $sformatf("request in cycle %0d for %s, which needs no ordered start",
                                     cycle, owner.describe()));
      else if (owner == grant_owner && grant_cycle < cycle)
        log.error("start", $sformatf("request in cycle %0d for %s, granted in cycle %0d", cycle,
                                     owner.describe(), grant_cycle));
      if (killed) owner = null;
      if (owner != null && round != null && owner == target_uop() && round.rise < 0 &&
          (round.killed < 0 || round.kind == START_YOUNGER))
        round.rise = cycle;
    end
    if (start_was && !grant_was && start_owner != null && !start_owner.squashed) begin
      count("start request held");
      if (owner != start_owner)
        log.error("start", $sformatf("request for %s dropped in cycle %0d before its grant, with the uop live",
                                     start_owner.describe(), cycle));
    end
    grant_was = vif.core_lsu_start_grant;
    if (grant_was) begin
      grant_owner = owner;
      grant_cycle = cycle;
      if (round != null && owner != null && owner == target_uop() && round.grant < 0)
        round.grant = cycle;
    end
    start_was = owner != null;
    start_owner = owner;

    // Non-cacheable loads return only after their start
    foreach (vif.lsu_core_result[p]) begin
      wd_tb_uop uop;
      if (!vif.lsu_core_result[p].valid || vif.lsu_core_result[p].exc) continue;
      uop = core.find_live(int'(vif.lsu_core_result[p].rob_tag));
      if (uop == null || !needs_start(uop)) continue;
      count("non-cacheable result after grant");
      if (!uop.granted)
        log.error("start", $sformatf("result in cycle %0d for %s before its start grant", cycle,
                                     uop.describe()));
    end
  endfunction

  // A shown load stays shown, or an older one is, until it is squashed, and
  // a load that no event meets is never shown (Interface Specification,
  // section 3.5)
  function void watch_replay();
    wd_replay_t rep = vif.lsu_core_replay;
    wd_tb_uop   shown = rep.valid ? core.find_live(int'(rep.rob_tag)) : null;
    if (rep.valid) replay_cycles++;
    if (replay_prev != null && !replay_prev.squashed && !replay_prev.committed) begin
      count("replay held");
      if (!rep.valid)
        log.error("replay", $sformatf("replay of %s, shown in cycle %0d, gone in cycle %0d while the load lives",
                                      replay_prev.describe(), replay_prev_cycle, cycle));
      else if (shown == null || shown.seq > replay_prev.seq)
        log.error("replay", $sformatf("replay of %s, shown in cycle %0d, replaced in cycle %0d by tag %0d, which is no older live load",
                                      replay_prev.describe(), replay_prev_cycle, cycle, rep.rob_tag));
    end
    if (shown != null) foreach (no_replay[i])
      if (no_replay[i] == shown)
        log.error("replay", $sformatf("replay in cycle %0d of %s, which no event met", cycle,
                                      shown.describe()));
    if (shown != null && shown.is_load() && !shown.replay) begin
      shown_uops.push_back(shown);
      shown_cycles.push_back(cycle);
    end
    replay_prev = shown != null && shown.is_load() ? shown : null;
    replay_prev_cycle = cycle;
  endfunction

  function longint first_shown(wd_tb_uop uop);
    foreach (shown_uops[i]) if (shown_uops[i] == uop) return shown_cycles[i];
    return -1;
  endfunction

  function void watch_round();
    wd_tb_uop target;
    if (round == null || round.finished) return;
    target = target_uop();
    if (round.killed < 0 && vif.core_lsu_recover.valid && core.recover_branch != null &&
        core.recover_branch == branch_uop())
      round.killed = cycle;
    if (round.killed < 0 && vif.core_lsu_flush.valid && target != null && target.squashed &&
        target.squash_cycle == cycle)
      round.killed = cycle;
    if (target != null && vif.core_lsu_st_issue.valid && vif.lsu_core_st_issue_ready &&
        target.has_sq && int'(vif.core_lsu_st_issue.sq_idx) == target.sq_idx && round.issue < 0 &&
        (core.store_port == target || round.hook_issue == cycle))
      round.issue = cycle;
    if (target != null && target.is_load() && round.issue < 0)
      foreach (core.load_port[p])
        if (core.load_port[p] == target && vif.core_lsu_ld_issue[p].valid &&
            vif.lsu_core_ld_issue_ready[p])
          round.issue = cycle;
    foreach (vif.lsu_core_result[p])
      if (vif.lsu_core_result[p].valid && target != null && !target.squashed &&
          int'(vif.lsu_core_result[p].rob_tag) == int'(target.dec.rob_tag) &&
          round.result_cycle < 0) begin
        round.result_port = p;
        round.result_cycle = cycle;
      end
    if (round.kind == DTLB_RECOVER && vif.lsu_ptw_req.valid && vif.ptw_lsu_req_ready &&
        vif.lsu_ptw_req.vpn == round.page)
      count(round.killed < 0 ? "walk for the page of a squashed load before the recovery" :
            "walk for the page of a squashed load after the recovery");
    if (round.kind == CLAIM_SNOOP) begin
      if (round.first_target != null && round.first_target.committed && round.target_commit < 0)
        round.target_commit = cycle;
      if (vif.l2_lsu_snp.valid && vif.lsu_l2_snp_ready && vif.l2_lsu_snp.line == round.line &&
          vif.l2_lsu_snp.op == SNP_INV && round.snoop_accepted < 0)
        round.snoop_accepted = cycle;
      if (round.snoop_accepted >= 0 && round.snoop_offered < 0 && vif.lsu_l2_srsp.valid &&
          vif.lsu_l2_srsp.op inside {SRSP_ACK, SRSP_ACK_DATA} && vif.lsu_l2_srsp.line == round.line)
        round.snoop_offered = cycle;
    end
  endfunction

  // Drives the store of a round in the cycle of the recovery that squashes
  // it, which the core may do (Interface Specification, section 3.3)
  virtual function void adjust_core_drive(longint cycle);
    wd_tb_uop     store;
    wd_st_issue_t issue = '0;
    super.adjust_core_drive(cycle);
    if (!meet_watch || round == null || !round.present_store || round.kill_at != cycle) return;
    store = target_uop();
    if (store == null || !store.squashed || store.squash_cycle != cycle || store.issued ||
        core.store_port != null || vif.core_lsu_st_issue.valid)
      return;
    issue.valid  = 1;
    issue.sq_idx = sq_idx_t'(store.sq_idx);
    issue.base   = store.base_value();
    issue.imm    = store.dec.imm;
    issue.data   = store.data_value();
    vif.core_lsu_st_issue = issue;
    round.hook_issue = cycle;
  endfunction

  // ==========================================================================
  // Round ends: positions reached and rules judged over the whole round
  // ==========================================================================

  function void finish_round(wd_tb_meet_round r);
    if (r.finished) return;
    r.finished = 1;
    case (r.kind)
      START_YOUNGER, START_OLDER, START_FLUSH, START_COMMIT: finish_start(r);
      STORE_SQUASHED, STORE_KEPT:                           finish_store(r);
      CLAIM_SNOOP:                                          finish_claim(r);
      default:                                              finish_dtlb(r);
    endcase
    if (core.verbose)
      log.info("meet", $sformatf("round %0d %s class %0d position %0d: kill %0d anchor %0d rise %0d grant %0d issue %0d snoop %0d/%0d result %0d@%0d",
                                 r.number, kind_names[r.kind], r.klass, r.position, r.killed,
                                 r.anchor_cycle, r.rise, r.grant, r.issue, r.snoop_accepted,
                                 r.snoop_offered, r.result_port, r.result_cycle));
  endfunction

  // ==========================================================================
  // Ordered start
  // ==========================================================================

  // One uop of the class. x20 holds a heap word, x24 a device word.
  function int ordered_uop(wd_tb_gen gen, int klass, int rd, int number);
    case (klass)
      ORD_AMO:      return gen.amo(amo_names[number % 4], rd, 20, 11);
      ORD_LR:       return gen.lr(rd, 20);
      ORD_SC:       return gen.sc(rd, 20, 12);
      ORD_NC_LOAD:  return gen.load(rd, 24, 0);
      default:      return gen.store(12, 24, 0);
    endcase
  endfunction

  // Loads after an LR take a late base and are not claimed. The claim
  // conditions name stores only, and the core model counts an LR as one.
  function int check_load(wd_tb_gen gen, int klass, int rd);
    if (klass inside {ORD_LR, ORD_SC}) begin
      void'(slow_copy(gen, 26, 20, 8));
      return gen.load(rd, 26, 0);
    end
    return gen.load(rd, klass >= ORD_NC_LOAD ? 24 : 20, 0);
  endfunction

  // The round holds commit on a slow uop, so that the ordered uop becomes
  // the oldest in the cycle that uop commits (the anchor). The uops before
  // take tags far from those given again after a flush.
  function void start_round(wd_tb_gen gen, int kind, int klass, int position, int number);
    wd_tb_meet_round r;
    wd_tb_gen        wrong = new("wrong");
    void'(gen.load_address(20, wd_tb_gen::HEAP + 64'h800 + 64'(64 * (number % 16))));
    void'(gen.load_address(24, wd_tb_ptw::IO_VA + 64'h100 + 64'(8 * number)));
    pause(gen);
    r = new_round(gen, kind, klass, position, number);
    for (int i = 0; i < 16; i++) void'(gen.addi(16, 16, 1));
    if (klass == ORD_SC) void'(gen.lr(23, 20));
    r.anchor = hold_commit(gen, 50);
    if (kind == START_COMMIT) gen.trace.flush_at_commit[r.anchor] = 1;
    if (kind == START_OLDER) begin
      r.branch = gen.branch();
      wrong.regs = gen.regs;
      wrong.pc = gen.pc;
      r.target = ordered_uop(wrong, klass, 22, number);
      r.target_wrong = 1;
      void'(check_load(wrong, klass, 18));
      void'(wrong.alu("add", 19, 22, 18));
      gen.trace.wrong_path[r.branch] = wrong.trace.insns;
      gen.trace.mispredict[r.branch] = 0;
      // Takes the tag of the squashed uop, and needs no start
      void'(gen.alu("or", 16, 16, 0));
      void'(check_load(gen, klass, 18));
      void'(ordered_uop(gen, klass, 22, number));
      void'(check_load(gen, klass, 19));
      return;
    end
    r.target = ordered_uop(gen, klass, 22, number);
    if (kind == START_YOUNGER) begin
      r.branch = gen.branch();
      wrong.regs = gen.regs;
      wrong.pc = gen.pc;
      void'(check_load(wrong, klass, 18));
      void'(wrong.store(13, klass >= ORD_NC_LOAD ? 24 : 20, 0));
      void'(ordered_uop(wrong, klass, 19, number + 1));
      void'(wrong.alu("add", 19, 22, 18));
      gen.trace.wrong_path[r.branch] = wrong.trace.insns;
      gen.trace.mispredict[r.branch] = 0;
    end
    void'(gen.alu("or", 16, 16, 0));
    void'(check_load(gen, klass, 18));
    void'(gen.alu("add", 19, 22, 18));
  endfunction

  // Youngers: cycle before the rise, the rise, one and two after it, the
  // grant and the cycle after it. Olders: anchor and up to three after it.
  // Flushes: anchor, rise, one and two after it. The grant comes first in
  // each class, so that the rise delay is learned before it is predicted.
  task test_killmeet_start(bit flushes);
    string    name = flushes ? "killmeet_start_flush" : "killmeet_start_recover";
    wd_tb_gen gen = new(name);
    int       number = 0;
    int       younger_order[6] = '{4, 2, 3, 5, 0, 1};
    int       flush_order[4] = '{2, 3, 0, 1};
    string    younger_labels[6] = '{"rise-1", "rise", "rise+1", "rise+2", "grant", "grant+1"};
    string    flush_labels[4] = '{"anchor", "rise", "rise+1", "rise+2"};
    watchdog = 1500000;
    setup_meet(gen);
    for (int klass = 0; klass < ORD_CLASSES; klass++)
      for (int repeat_round = 0; repeat_round < 3; repeat_round++) begin
        if (!flushes) begin
          foreach (younger_order[i]) begin
            start_round(gen, START_YOUNGER, klass, younger_order[i], number++);
            want(START_YOUNGER, klass, younger_labels[younger_order[i]]);
          end
          for (int position = 0; position < 4; position++) begin
            start_round(gen, START_OLDER, klass, position, number++);
            want(START_OLDER, klass, $sformatf("anchor+%0d", position));
          end
        end else begin
          // A grant-cycle round first gives the rise delay
          start_round(gen, START_YOUNGER, klass, 4, number++);
          foreach (flush_order[i]) begin
            start_round(gen, START_FLUSH, klass, flush_order[i], number++);
            want(START_FLUSH, klass, flush_labels[flush_order[i]]);
          end
          start_round(gen, START_COMMIT, klass, 0, number++);
          want(START_COMMIT, klass, "anchor+0");
        end
      end
    void'(gen.load(18, 20, 0));
    start_meet(gen);
    run_meet(600000);
    report_meet(name);
    expect_at_least("start requests seen", start_cycles, 20);
    expect_at_least(flushes ? "flushes" : "recoveries", flushes ? core.flushes : core.recoveries,
                    flushes ? 40 : 100);
    finish_counters();
  endtask

  function void plan_start();
    wd_tb_uop anchor = anchor_uop();
    wd_tb_uop branch = branch_uop();
    wd_tb_uop target = target_uop();
    longint   predicted;
    if (anchor == null) return;
    if (anchor.committed && round.anchor_cycle < 0) round.anchor_cycle = cycle;
    if (round.rise == cycle && round.anchor_cycle >= 0 && round.kind inside {START_YOUNGER, START_FLUSH})
      rise_delay[round.klass] = int'(round.rise - round.anchor_cycle);

    // The grant is placed from the rise
    if (round.rise == cycle && core.grant_pending && round.killed < 0)
      case (round.kind)
        START_YOUNGER: core.grant_at = cycle + (round.position == 4 ? 2 :
                                                round.position == 5 ? 1 : 4);
        START_FLUSH:   core.grant_at = cycle + 6;
        default: ;
      endcase
    if (round.planned) begin
      // A request that never rises leaves the branch held; it is let go
      if (round.kill_at < 0 && round.flush_at < 0 && round.killed < 0 &&
          anchor.wb_at >= 0 && cycle > anchor.wb_at + 200) begin
        log.error("test", $sformatf("round %0d: no start request for the ordered uop by cycle %0d",
                                    round.number, cycle));
        release_branch(branch, cycle + 1);
      end
      return;
    end
    if (anchor.wb_at < 0) return;
    predicted = anchor.wb_at + longint'(rise_delay[round.klass]);
    case (round.kind)
      START_YOUNGER: begin
        if (branch == null) return;
        if (round.position <= 1) begin
          release_branch(branch, predicted - (round.position == 0 ? 1 : 0));
          round.planned = 1;
        end else if (round.rise == cycle) begin
          release_branch(branch, cycle + (round.position == 2 ? 1 : 2));
          round.planned = 1;
        end
      end
      START_OLDER: begin
        if (branch == null) return;
        release_branch(branch, anchor.wb_at + longint'(round.position));
        round.planned = 1;
      end
      START_FLUSH: begin
        if (round.position == 0) round.flush_at = anchor.wb_at;
        else if (round.position == 1) round.flush_at = predicted;
        else if (round.rise == cycle) round.flush_at = cycle + round.position - 1;
        else return;
        round.planned = 1;
      end
      default: round.planned = 1;
    endcase
  endfunction

  function void finish_start(wd_tb_meet_round r);
    longint kill = r.killed;
    if (kill < 0) begin
      log.error("test", $sformatf("round %0d (%s, %s): no recovery or flush met it", r.number,
                                  kind_names[r.kind], class_names[r.klass]));
      return;
    end
    case (r.kind)
      START_YOUNGER: begin
        if (r.rise >= 0) begin
          if (kill == r.rise - 1) hit(r, "rise-1");
          if (kill == r.rise) hit(r, "rise");
          if (kill == r.rise + 1) hit(r, "rise+1");
          if (kill == r.rise + 2) hit(r, "rise+2");
        end
        if (r.grant >= 0 && kill == r.grant) hit(r, "grant");
        if (r.grant >= 0 && kill == r.grant + 1) hit(r, "grant+1");
        if (r.rise < 0) log.error("test", $sformatf("round %0d: ordered uop kept by the recovery never asked to start",
                                                    r.number));
      end
      START_OLDER, START_COMMIT: begin
        if (r.anchor_cycle >= 0 && kill >= r.anchor_cycle)
          hit(r, $sformatf("anchor+%0d", kill - r.anchor_cycle));
        if (r.rise >= 0)
          log.error("start", $sformatf("round %0d: request in cycle %0d for an ordered uop behind an uncommitted branch",
                                       r.number, r.rise));

      end
      START_FLUSH: begin
        if (r.anchor_cycle >= 0 && kill == r.anchor_cycle) hit(r, "anchor");
        if (r.rise >= 0 && kill >= r.rise && kill <= r.rise + 2)
          hit(r, kill == r.rise ? "rise" : $sformatf("rise+%0d", kill - r.rise));
        else if (r.rise < 0 && r.anchor_cycle >= 0 &&
                 kill == r.anchor_cycle + longint'(rise_delay[r.klass]))
          hit(r, "rise");
      end
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Store resolution
  // ==========================================================================

  // The store's base waits for a slow copy, so loads younger than it perform
  // first. Older loads of the same bytes perform before it. After the round
  // a store takes the squashed store's entry and a load reads its bytes.
  function void store_round(wd_tb_gen gen, int kind, int position, int number);
    wd_tb_meet_round r;
    wd_tb_gen        wrong = new("wrong");
    int              base = number % 2 == 0 ? 2 : 20;
    int              offset = 64 * (number % 8) + 8 * ((number / 2) % 4);
    pause(gen);
    r = new_round(gen, kind, 0, position, number);
    r.older.push_back(gen.load(14, base, offset));
    r.older.push_back(gen.load(15, base, offset + 4, 2));
    r.anchor = slow_copy(gen, 21, base, 20);
    if (kind == STORE_KEPT) begin
      r.target = gen.store(12 + number % 3, 21, offset);
      r.between.push_back(gen.load(16, base, offset));
      r.between.push_back(gen.load(17, base, offset + 2, 1));
    end
    r.branch = gen.branch();
    wrong.regs = gen.regs;
    wrong.pc = gen.pc;
    if (kind == STORE_SQUASHED) begin
      r.target = wrong.store(12 + number % 3, 21, offset);
      r.target_wrong = 1;
    end
    void'(wrong.load(18, base, offset));
    void'(wrong.load(19, base, offset + 4, 2));
    void'(wrong.alu("add", 25, 18, 19));
    gen.trace.wrong_path[r.branch] = wrong.trace.insns;
    gen.trace.mispredict[r.branch] = 0;
    void'(gen.store(13, base, offset + 32));
    void'(gen.load(18, base, offset));
    void'(gen.load(19, base, offset + 32));
    void'(gen.alu("add", 25, 18, 19));
  endfunction

  task test_killmeet_store_resolve();
    wd_tb_gen gen = new("killmeet_store_resolve");
    int       number = 0;
    watchdog = 1500000;
    setup_meet(gen);
    for (int repeat_round = 0; repeat_round < 3; repeat_round++)
      for (int position = 0; position < 5; position++) begin
        store_round(gen, STORE_SQUASHED, position, number++);
        store_round(gen, STORE_KEPT, position, number++);
      end
    for (int position = 0; position < 5; position++) begin
      want(STORE_SQUASHED, 0, $sformatf("issue+%0d", position));
      want(STORE_KEPT, 0, $sformatf("issue+%0d", position));
    end
    start_meet(gen);
    run_meet(600000);
    report_meet("killmeet_store_resolve");
    expect_at_least("recoveries", core.recoveries, 30);
    finish_counters();
  endtask

  function void plan_store();
    wd_tb_uop source = anchor_uop();
    wd_tb_uop branch = branch_uop();
    if (round.planned || source == null || branch == null || source.wb_at < 0) return;
    foreach (round.older[i]) begin
      wd_tb_uop load = member(round.older[i], 0);
      if (load != null) no_replay.push_back(load);
    end
    foreach (round.between[i]) begin
      wd_tb_uop load = member(round.between[i], 0);
      if (load != null) round.first_between.push_back(load);
    end
    // The store issues in the cycle its base writes back
    release_branch(branch, source.wb_at + longint'(round.position));
    round.present_store = round.kind == STORE_SQUASHED && round.position == 0;
    round.planned = 1;
  endfunction

  function void finish_store(wd_tb_meet_round r);
    wd_tb_uop between[$] = r.first_between;
    wd_tb_uop oldest = null;
    // A squashed store that the block did not take in its squash cycle
    // never issues
    if (r.kind == STORE_SQUASHED && r.issue < 0 && r.killed >= 0) begin
      count("squashed store not taken in its squash cycle");
      return;
    end
    if (r.killed < 0 || r.issue < 0) begin
      log.error("test", $sformatf("round %0d (%s): recovery %0d, store issue %0d", r.number,
                                  kind_names[r.kind], r.killed, r.issue));
      return;
    end
    if (r.killed >= r.issue && r.killed <= r.issue + 4) hit(r, $sformatf("issue+%0d", r.killed - r.issue));
    if (r.kind != STORE_KEPT) return;

    // The oldest younger load that performed before the store was issued is
    // shown first, before it can commit
    foreach (between[i]) if (between[i].result_seen && between[i].result_cycle < r.issue) begin
      oldest = between[i];
      break;
    end
    if (oldest == null) return;
    count("store replays the oldest younger performed load");

    if (first_shown(oldest) < 0)
      log.error("replay", $sformatf("round %0d: store issued in cycle %0d never replayed %s, which performed in cycle %0d",
                                    r.number, r.issue, oldest.describe(), oldest.result_cycle));
    foreach (between[i])
      if (between[i] != oldest && first_shown(between[i]) >= 0 &&
          (first_shown(oldest) < 0 || first_shown(between[i]) < first_shown(oldest)))
        log.error("replay", $sformatf("round %0d: %s shown in cycle %0d ahead of the older marked %s",
                                      r.number, between[i].describe(), first_shown(between[i]),
                                      oldest.describe()));
  endfunction

  // ==========================================================================
  // Claims and snoops
  // ==========================================================================

  // A slow uop holds commit. An sp load of the snooped line is claimed
  // before the branch, and one of another line beside it. The wrong path
  // has fillers, then sp and s0 loads of the snooped line, whose claims are
  // due in the recovery cycle.
  function void claim_round(wd_tb_gen gen, int position, int number);
    wd_tb_meet_round r;
    wd_tb_gen        wrong = new("wrong");
    int              line = number % 16;
    int              other = (number + 8) % 16;
    logic [63:0]     address;
    pause(gen);
    r = new_round(gen, CLAIM_SNOOP, 0, position, number);
    r.anchor = hold_commit(gen, 40);
    r.target = gen.load(16, 2, 64 * line + 8);
    address = gen.regs[2] + 64'(64 * line);
    r.line = line_of(address);
    r.control.push_back(gen.load(17, 2, 64 * other + 16));
    r.branch = gen.branch();
    wrong.regs = gen.regs;
    wrong.pc = gen.pc;
    for (int i = 0; i < 12; i++) void'(wrong.addi(25, 25, 1));
    r.younger.push_back(wrong.load(18, 2, 64 * line + 16));
    r.younger.push_back(wrong.load(19, 2, 64 * line + 24));
    r.younger.push_back(wrong.load(26, 8, 64 * line + 32));
    void'(wrong.alu("add", 25, 18, 19));
    gen.trace.wrong_path[r.branch] = wrong.trace.insns;
    gen.trace.mispredict[r.branch] = 0;
    void'(gen.load(18, 2, 64 * line + 8));
    void'(gen.load(19, 2, 64 * line + 16));
    // The loaded registers are dead, so the second agent may write the words
    for (int rd = 16; rd < 20; rd++) void'(gen.addi(rd, 0, rd));
  endfunction

  // Positions: recovery at D+4 of the first wrong-path load (its claim),
  // D+5, D+6 and D+3; the snoop is accepted one cycle before, in or one
  // cycle after the recovery
  task test_killmeet_claim_snoop();
    wd_tb_gen gen = new("killmeet_claim_snoop");
    int       number = 0;
    string    labels[4] = '{"claim", "claim+1", "claim+2", "claim-1"};
    watchdog = 1500000;
    setup_meet(gen);
    for (int repeat_round = 0; repeat_round < 6; repeat_round++)
      for (int position = 0; position < 4; position++) claim_round(gen, position, number++);
    foreach (labels[i]) want(CLAIM_SNOOP, 0, labels[i]);
    for (int shift = -1; shift <= 1; shift++) want(CLAIM_SNOOP, 0, {"snoop", signed_text(shift)});
    start_meet(gen);
    run_meet(600000);
    report_meet("killmeet_claim_snoop");
    expect_at_least("recoveries", core.recoveries, 24);
    expect_at_least("snoops answered", l2.snoops_answered, 20);
    finish_counters();
  endtask

  function void plan_claim();
    wd_tb_uop first = member(round.younger.size() > 0 ? round.younger[0] : -1, 1);
    wd_tb_uop branch = branch_uop();
    int       offsets[4] = '{4, 5, 6, 3};
    if (!round.planned) begin
      if (first == null || branch == null || first.d_cycle < 0) return;
      foreach (round.control[i]) begin
        wd_tb_uop load = member(round.control[i], 0);
        if (load != null) no_replay.push_back(load);
      end
      round.first_target = target_uop();
      round.first_younger = first;
      release_branch(branch, first.d_cycle + longint'(offsets[round.position]));
      round.snoop_at = round.kill_at + longint'(round.number / 4 % 3) - 1;
      round.planned = 1;
    end
    // Injected now, the snoop is offered in the next cycle
    if (round.snoop_at == cycle + 1) begin
      if (l2.snoopable(round.line) && l2.snoop_wait.size() == 0 && l2.holds.exists(round.line))
        l2.inject_snoop(round.line, SNP_INV);
      else log.info("meet", $sformatf("round %0d: line %h not snoopable in cycle %0d", round.number,
                                      round.line, cycle + 1));
    end
  endfunction

  function void finish_claim(wd_tb_meet_round r);
    wd_tb_uop first = r.first_younger;
    wd_tb_uop target = r.first_target;
    longint   shown;
    if (r.killed < 0 || first == null || first.d_cycle < 0) begin
      log.error("test", $sformatf("round %0d: recovery %0d, wrong-path load decoded %0d", r.number,
                                  r.killed, first == null ? -1 : first.d_cycle));
      return;
    end
    if (r.killed >= first.d_cycle + 3 && r.killed <= first.d_cycle + 6)
      hit(r, r.killed == first.d_cycle + 4 ? "claim" :
          {"claim", signed_text(r.killed - first.d_cycle - 4)});
    if (r.snoop_accepted >= 0 && r.snoop_accepted >= r.killed - 1 && r.snoop_accepted <= r.killed + 1)
      hit(r, {"snoop", signed_text(r.snoop_accepted - r.killed)});

    // A claimed load whose stack-cache read returned data in D+6 performed
    // from its claim, so an invalidation accepted from then on marks it, and
    // it is shown no later than the cycle after the answer is first offered
    if (target == null || r.snoop_accepted < 0 || r.snoop_offered < 0) return;
    if (!target.claimed || r.result_port < 0 || r.result_port > 1) return;
    if (target.d_cycle + 4 > r.snoop_accepted) return;
    if (r.target_commit >= 0 && r.target_commit <= r.snoop_offered + 1) return;
    count("claimed load met by an invalidation is shown");
    shown = first_shown(target);

    if (shown < 0 || shown > r.snoop_offered + 1)
      log.error("replay", $sformatf("round %0d: %s, claimed in cycle %0d with data in %0d, met by the invalidation of line %h accepted in %0d and answered in %0d, shown %s",
                                    r.number, target.describe(), target.d_cycle + 4, r.result_cycle,
                                    r.line, r.snoop_accepted, r.snoop_offered,
                                    shown < 0 ? "never" : $sformatf("only in cycle %0d", shown)));
  endfunction

  // ==========================================================================
  // DTLB misses
  // ==========================================================================

  // Cold pages miss the DTLB, and a fault page misses it on every access.
  // Loads older than the branch miss and survive, wrong-path loads miss on
  // the same page, on another cold page and on the fault page, and loads
  // after the recovery use those pages again.
  function void dtlb_round(wd_tb_gen gen, int kind, int position, int number);
    wd_tb_meet_round r;
    wd_tb_gen        wrong = new("wrong");
    logic [63:0]     first_page = cold_page(2 * number);
    logic [63:0]     second_page = cold_page(2 * number + 1);
    int              fault_page = number % 2 == 0 ? 0 : 6;
    int              cause = wd_tb_ptw::fault_cause(fault_page, 0);
    int              offset = 8 * (number % 32);
    seed_page(gen, first_page);
    seed_page(gen, second_page);
    void'(gen.load_address(20, first_page));
    void'(gen.load_address(22, second_page));
    void'(gen.load_address(21, wd_tb_ptw::FAULT_VA + 64'(4096 * fault_page)));
    pause(gen);
    r = new_round(gen, kind, 0, position, number);
    r.page = 36'(second_page >> 12);
    r.anchor = hold_commit(gen, 40);
    r.older.push_back(gen.load(16, 20, offset));
    r.older.push_back(gen.load_fault(17, 21, 16, cause));
    if (kind == DTLB_RECOVER) begin
      r.branch = gen.branch();
      wrong.regs = gen.regs;
      wrong.pc = gen.pc;
      r.target = wrong.load(18, 20, offset + 256);
      r.target_wrong = 1;
      void'(wrong.load(19, 22, 24));
      void'(wrong.load(23, 21, 32));
      void'(wrong.alu("add", 25, 18, 19));
      gen.trace.wrong_path[r.branch] = wrong.trace.insns;
      gen.trace.mispredict[r.branch] = 0;
    end else begin
      r.target = gen.load(18, 20, offset + 256);
      void'(gen.load(19, 22, 24));
      void'(gen.load_fault(23, 21, 32, cause));
    end
    void'(gen.load(24, 22, 40));
    void'(gen.load(25, 20, offset + 512));
    void'(gen.load_fault(26, 21, 56, cause));
    void'(gen.alu("add", 25, 24, 25));
  endfunction

  task test_killmeet_dtlb_miss();
    wd_tb_gen gen = new("killmeet_dtlb_miss");
    int       number = 0;
    watchdog = 1500000;
    setup_meet(gen);
    for (int repeat_round = 0; repeat_round < 3; repeat_round++)
      for (int position = 1; position <= 4; position++) begin
        dtlb_round(gen, DTLB_RECOVER, position, number++);
        dtlb_round(gen, DTLB_FLUSH, position, number++);
      end
    for (int position = 1; position <= 4; position++) begin
      want(DTLB_RECOVER, 0, $sformatf("issue+%0d", position));
      want(DTLB_FLUSH, 0, $sformatf("issue+%0d", position));
    end
    start_meet(gen);
    ptw.min_latency = 4;
    ptw.max_latency = 16;
    run_meet(600000);
    report_meet("killmeet_dtlb_miss");
    $display("measure: killmeet_dtlb_miss: %0d walks, %0d started within 2 cycles of a recovery for a page only squashed loads wanted",
             ptw.walks, killed_walks);
    expect_at_least("recoveries", core.recoveries, 12);
    expect_at_least("faults checked at commit", core.exceptions_checked, 24);
    finish_counters();
  endtask

  function void plan_dtlb();
    wd_tb_uop target = target_uop();
    if (round.planned || target == null || !target.issued) return;
    if (round.kind == DTLB_RECOVER) release_branch(branch_uop(), target.issue_cycle + longint'(round.position));
    else round.flush_at = target.issue_cycle + longint'(round.position);
    round.planned = 1;
  endfunction

  function void finish_dtlb(wd_tb_meet_round r);
    if (r.killed < 0 || r.issue < 0) begin
      log.error("test", $sformatf("round %0d (%s): kill %0d, load issue %0d", r.number,
                                  kind_names[r.kind], r.killed, r.issue));
      return;
    end
    if (r.killed > r.issue && r.killed <= r.issue + 4) hit(r, $sformatf("issue+%0d", r.killed - r.issue));
    if (r.result_cycle >= 0 && r.result_cycle < r.killed) count("squashed load had its result before the kill");
    else count("squashed load met the kill before its result");
  endfunction

endclass
