// ============================================================================
// wd_tb_lrsc.svh  LR/SC loop progress against a writing second agent
// ============================================================================

// The SC of a second-LR round may fail once the first LR's hold has run
// out, so either outcome is taken here and the round's check decides
class wd_tb_second_judge extends wd_tb_judge;

  wd_tb_log log;
  bit       sc_entry[int];

  function new(wd_tb_log log);
    this.log = log;
  endfunction

  virtual function bit store_done(wd_tb_uop uop, wd_st_done_t done, longint cycle);
    if (!sc_entry.exists(uop.index) || done.exc) return 0;
    if (!done.has_data || done.data > 1) log.error("second", $sformatf("SC data %h: %s", done.data, uop.describe()));
    uop.insn.rd_value = done.data;
    return 1;
  endfunction

endclass

class wd_tb_lrsc extends wd_tb_amospin;

  localparam logic [63:0] LOCK_AREA = wd_tb_ptw::RAM_VA + 64'h0009_c000;

  // Loop shape and limits
  localparam int LOOPS        = 24;
  localparam int MAX_FILLER   = 15;
  localparam int AGENT_GAP    = 8;
  localparam int SETTLE_CYCLES = 500;

  // Holds keep a snoop waiting for at most 128 cycles in a row (Interface
  // Specification, section 7.1). The margin covers the other conditions of
  // snoop ready, which in this test are the two snoop slots.
  localparam int HOLD_WAIT    = 128;
  localparam int WAIT_MARGIN  = 16;

  // Every loop of a constrained pair meets the conditions of section 7.1, so
  // each SC must succeed on its first try
  localparam int MAX_TRIES    = 1;

  // One counter line per size
  typedef struct {
    string       name;
    int          size;
    logic [63:0] counter_va;
    logic [43:0] counter_pa;
    logic [37:0] line;
    logic [63:0] initial_value;
    int          loops;
  } lock_t;

  lock_t       locks[$];
  bit          lock_drive;
  bit          lock_watch;
  int          lock_of_entry[int];
  bit          sc_entry[int];
  longint      lr_done_at[int];
  longint      snoop_since_lr[int];
  int          sc_failures;
  int          sc_done;
  int          worst_lr_to_sc = -1;
  int          agent_snoops;
  int          agent_invalidations;
  int          agent_direct;
  longint      last_direct = -100;
  longint      offered_at[logic [37:0]];
  int          worst_wait = -1;

  // Snoop queued behind a reservation hold
  localparam int BEHIND_ROUNDS = 4;
  localparam int BEHIND_PARK   = 400;
  bit          behind_watch;
  int          behind_lr[int];
  int          behind_sc[int];
  int          behind_hold_entry[int];
  logic [37:0] behind_held_line[$];
  logic [37:0] behind_other_line[$];
  longint      behind_inject_at[$];
  longint      behind_sc_grant[$];

  // Second LR of a reserved line ahead of the SC
  localparam int LRSC_HOLD      = 64;
  localparam int ATOMIC_HOLD    = 32;
  localparam int SECOND_ROUNDS  = 8;
  localparam int SECOND_FIRST   = 20;
  localparam int SECOND_MARGIN  = 4;
  localparam int SECOND_REACHED = 3;
  bit          second_watch;
  int          second_lr1[int];
  int          second_lr2[int];
  int          second_sc[int];
  int          second_park1[int];
  int          second_park2[int];
  logic [37:0] second_line[$];
  longint      second_lr1_done[$];
  longint      second_lr2_done[$];
  longint      second_inject_at[$];
  longint      second_sc_grant[$];
  longint      second_sc_done[$];
  bit          second_sc_ok[$];

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "lrsc_progress":     test_lrsc_progress();
      "snoop_behind_hold": test_snoop_behind_hold();
      "review_second_lr":  test_second_lr();
      default:             super.dispatch(name);
    endcase
  endtask

  // ==========================================================================
  // Program
  // ==========================================================================

  // x20 points at the counter. Each loop is LR, the increment, up to 15 more
  // integer uops and SC, then the branch that would retry on failure.
  function void lock_loops(wd_tb_gen gen, ref lock_t lock);
    void'(gen.load_address(20, lock.counter_va));
    pause(gen);
    for (int i = 0; i < LOOPS; i++) begin
      int entry;
      int filler = $urandom_range(MAX_FILLER);
      entry = gen.lr(23, 20, lock.size);
      lock_of_entry[entry] = locks.size();
      void'(gen.addi(24, 23, 1));
      for (int k = 0; k < filler; k++) void'(gen.alu(k % 2 ? "xor" : "add", 26, 26, 27));
      entry = gen.sc(25, 20, 24, lock.size);
      lock_of_entry[entry] = locks.size();
      sc_entry[entry] = 1;
      void'(gen.branch());
      lock.loops++;
    end
    // The counter read back through the core
    void'(gen.load(28, 20, 0, lock.size));
    pause(gen);
  endfunction

  function void add_lock(wd_tb_gen gen, string name, int size, logic [63:0] counter_va);
    lock_t       lock;
    logic [63:0] paddr;
    logic [63:0] doubleword;
    lock.name = name;
    lock.size = size;
    lock.counter_va = counter_va;
    void'(wd_tb_ptw::translate(counter_va, paddr));
    lock.counter_pa = paddr[43:0];
    lock.line = paddr[43:6];
    lock.initial_value = size == 3 ? {32'($urandom()), 32'($urandom())} : 64'($urandom_range(1 << 30));
    doubleword = {32'($urandom()), 32'($urandom())};
    if (size == 3) doubleword = lock.initial_value;
    else if (counter_va[2]) doubleword[63:32] = lock.initial_value[31:0];
    else doubleword[31:0] = lock.initial_value[31:0];
    gen.memory.write_word({counter_va[63:3], 3'b000}, doubleword);
    gen.trace.initial_memory.write_word({counter_va[63:3], 3'b000}, doubleword);
    lock.loops = 0;
    lock_loops(gen, lock);
    locks.push_back(lock);
  endfunction

  // The words of a lock line other than its counter are the second agent's,
  // which the agent plan leaves out for a line with an LR
  function void share_lock_lines();
    foreach (locks[i]) begin
      for (int w = 0; w < 8; w++) begin
        logic [43:0] address = {locks[i].line, 6'(8 * w)};
        if (address[43:3] == locks[i].counter_pa[43:3]) continue;
        l2.shared_word[address] = 1;
      end
      l2.shared_line[locks[i].line] = 1;
    end
  endfunction

  // ==========================================================================
  // Second agent and monitors
  // ==========================================================================

  virtual function void adjust_core_drive(longint cycle);
    super.adjust_core_drive(cycle);
    if (lock_drive) drive_agent(cycle);
  endfunction

  virtual function void observe();
    super.observe();
    if (lock_watch) observe_locks();
    if (behind_watch) observe_behind();
    if (second_watch) observe_second();
  endfunction

  // While this L1 holds a lock line, an invalidation for a write is kept
  // waiting at every moment; while it does not, the agent writes the line
  // at once every AGENT_GAP cycles, also after the last SC of the line.
  function void drive_agent(longint cycle);
    foreach (locks[i]) begin
      logic [37:0] line = locks[i].line;
      if (l2.snoop_pending(line)) continue;
      if (l2.state_of(line) != MESI_I) begin
        l2.inject_snoop(line, SNP_INV, 1);
        agent_snoops++;
      end else if (cycle - last_direct >= AGENT_GAP && !l2.grant_open.exists(line) &&
                   !l2.pending_grant(line)) begin
        l2.agent_store(line, cycle, -1);
        last_direct = cycle;
        agent_direct++;
      end
    end
  endfunction

  function void observe_locks();
    wd_st_done_t done = vif.lsu_core_st_done;
    wd_l2_snp_t  snp = vif.l2_lsu_snp;
    wd_tb_uop    uop;

    // Wait of each offered snoop of a lock line
    if (snp.valid) begin
      foreach (locks[i])
        if (locks[i].line == snp.line && !offered_at.exists(snp.line)) offered_at[snp.line] = cycle;
      if (vif.lsu_l2_snp_ready && offered_at.exists(snp.line)) begin
        int wait_cycles = int'(cycle - offered_at[snp.line]);
        if (wait_cycles > worst_wait) worst_wait = wait_cycles;
        if (wait_cycles > HOLD_WAIT + WAIT_MARGIN)
          log.error("lrsc", $sformatf("snoop of lock line %h accepted after %0d cycles, bound %0d",
                                      snp.line, wait_cycles, HOLD_WAIT + WAIT_MARGIN));
        if (snp.op == SNP_INV) agent_invalidations++;
        offered_at.delete(snp.line);
        foreach (locks[i])
          if (locks[i].line == snp.line && lr_done_at.exists(i) && !snoop_since_lr.exists(i))
            snoop_since_lr[i] = cycle;
      end
    end

    // The reservation hold keeps snoops of the line off at least until the
    // SC of the loop is granted its start (Interface Specification, section
    // 7.1), watched for half of LRSC_HOLD from the LR's completion
    if (vif.lsu_core_start_req.valid && vif.core_lsu_start_grant) begin
      uop = core.find_live(int'(vif.lsu_core_start_req.rob_tag));
      if (uop != null && !uop.wrong_path && sc_entry.exists(uop.index)) begin
        int lock = lock_of_entry[uop.index];
        if (lr_done_at.exists(lock)) begin
          if (snoop_since_lr.exists(lock) && snoop_since_lr[lock] < lr_done_at[lock] + RESERVE_WATCH) begin
            log.error("lrsc", $sformatf("%s: snoop of line %h accepted in %0d, %0d cycles after the LR completed and before the SC start grant in %0d",
                                        locks[lock].name, locks[lock].line, snoop_since_lr[lock],
                                        snoop_since_lr[lock] - lr_done_at[lock], cycle));
          end
        end
      end
    end

    // LR and SC completions
    if (!done.valid) return;
    uop = core.find_live(int'(done.rob_tag));
    if (uop == null || uop.wrong_path || !lock_of_entry.exists(uop.index)) return;
    if (!sc_entry.exists(uop.index)) begin
      lr_done_at[lock_of_entry[uop.index]] = cycle;
      snoop_since_lr.delete(lock_of_entry[uop.index]);
      return;
    end
    sc_done++;
    if (done.exc || done.data != 0) sc_failures++;
    if (lr_done_at.exists(lock_of_entry[uop.index])) begin
      int distance = int'(cycle - lr_done_at[lock_of_entry[uop.index]]);
      if (distance > worst_lr_to_sc) worst_lr_to_sc = distance;
    end
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  // Constrained LR/SC increment loops on a doubleword and a word counter,
  // while the second agent writes the other words of each counter's line as
  // often as the port allows: an invalidation is offered whenever this L1
  // holds the line (Interface Specification, sections 6.1 and 7.1). Every SC
  // must succeed within MAX_TRIES tries, every offered snoop of a lock line
  // must be accepted within the hold bound, and each counter must end at its
  // initial value plus its number of loops, in the core and in the L2.
  task test_lrsc_progress();
    wd_tb_gen gen = new("lrsc_progress");
    int       expected_sc = 0;
    watchdog = 400000;
    gen.setup();
    seed_page(gen, LOCK_AREA);
    add_lock(gen, "lr.d/sc.d", 3, LOCK_AREA + 64'h0088);
    add_lock(gen, "lr.w/sc.w", 2, LOCK_AREA + 64'h0104);

    start_block();
    busy_system(0);
    load_program(gen.trace);
    share_lock_lines();
    core.issue_delay_pct = 0;
    l2.write_pct = 0;
    l2.grant_e_pct = 0;
    ptw.ready_percent = 100;
    lock_watch = 1;
    lock_drive = 1;
    run_spin(200000);
    lock_drive = 0;
    settle_locks();
    lock_watch = 0;

    foreach (locks[i]) expected_sc += locks[i].loops;
    $display("measure: %0d SCs, %0d failed, worst LR to SC %0d cycles, %0d invalidations offered, %0d accepted, %0d direct agent writes, worst snoop wait %0d cycles",
             sc_done, sc_failures, worst_lr_to_sc, agent_snoops, agent_invalidations, agent_direct,
             worst_wait);
    measure("lrsc_progress", $sformatf("%0d of %0d SCs succeeded on the first try, worst LR to SC %0d cycles, worst lock-line snoop wait %0d cycles, %0d second-agent invalidations accepted",
                                       sc_done - sc_failures, expected_sc, worst_lr_to_sc, worst_wait,
                                       agent_invalidations));
    l2.report_offer("lrsc_progress");
    if (sc_failures > expected_sc * (MAX_TRIES - 1))
      log.error("lrsc", $sformatf("%0d SC failures in %0d loops, at most %0d tries a loop allowed",
                                  sc_failures, expected_sc, MAX_TRIES));
    expect_at_least("SCs completed", sc_done, expected_sc);
    // The agent must contend: about one write a loop once it takes the line
    expect_at_least("second-agent invalidations accepted", agent_invalidations, expected_sc / 2);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    finish_counters();
  endtask

  // Each lock line is invalidated so that the L2 model holds its last data,
  // then each counter is compared with its initial value plus its loops
  task settle_locks();
    int waited = 0;
    bit pending = 1;
    foreach (locks[i]) l2.inject_snoop(locks[i].line, SNP_INV, 0);
    while (pending && waited < SETTLE_CYCLES) begin
      step();
      waited++;
      pending = 0;
      foreach (locks[i]) if (l2.snoop_pending(locks[i].line)) pending = 1;
    end
    if (pending)
      log.error("lrsc", $sformatf("final invalidations of the lock lines not answered after %0d cycles",
                                  SETTLE_CYCLES));
    foreach (locks[i]) begin
      logic [63:0] word = l2.memory.read_word({20'h0, locks[i].counter_pa[43:3], 3'b000});
      logic [63:0] value = word;
      logic [63:0] expected = locks[i].initial_value + 64'(locks[i].loops);
      if (locks[i].size == 2) begin
        value = locks[i].counter_pa[2] ? 64'(word[63:32]) : 64'(word[31:0]);
        expected = 64'(expected[31:0]);
      end
      if (value !== expected)
        log.error("lrsc", $sformatf("%s counter at %h is %h in the L2 after %0d loops, expected %h",
                                    locks[i].name, locks[i].counter_pa, value, locks[i].loops, expected));
    end
  endtask

  // ==========================================================================
  // Snoop queued behind a reservation hold
  // ==========================================================================

  // x20 points at the reserved word and x21 at a line of its own, brought in
  // by a store or a load. The SC waits behind a multiply whose writeback is
  // set once the LR completes, so that the SC starts within the first
  // condition of a constrained pair (Interface Specification, section 7.1).
  function int behind_delay(int round);
    return 15 + 10 * round;
  endfunction

  function void behind_round(wd_tb_gen gen, int round);
    logic [63:0] held_va = LOCK_AREA + 64'h400 + 64'(128 * round) + 64'(8 * round);
    logic [63:0] other_va = LOCK_AREA + 64'h800 + 64'(64 * round);
    logic [63:0] paddr;
    int          entry;
    void'(wd_tb_ptw::translate(held_va, paddr));
    behind_held_line.push_back(paddr[43:6]);
    void'(wd_tb_ptw::translate(other_va, paddr));
    behind_other_line.push_back(paddr[43:6]);
    behind_inject_at.push_back(-1);
    behind_sc_grant.push_back(-1);

    void'(gen.load_address(20, held_va));
    void'(gen.load_address(21, other_va));
    if (round % 2 == 1) void'(gen.store(22, 21, 0));
    else void'(gen.load(22, 21, 0));
    pause(gen);
    entry = gen.lr(23, 20);
    behind_lr[entry] = round;
    void'(gen.addi(24, 23, 1));
    entry = hold_commit(gen, BEHIND_PARK);
    behind_hold_entry[entry] = round;
    entry = gen.sc(25, 20, 24);
    behind_sc[entry] = round;
    pause(gen);
  endfunction

  // Two cycles after the LR completes its reservation hold has begun. The
  // held line's invalidation is offered then, with the other line's snoop
  // queued right behind it.
  function void observe_behind();
    wd_st_done_t done = vif.lsu_core_st_done;
    wd_tb_uop    uop;
    foreach (behind_inject_at[r])
      if (behind_inject_at[r] == cycle) begin
        l2.inject_snoop(behind_held_line[r], SNP_INV, 0);
        l2.inject_snoop(behind_other_line[r], r % 2 == 1 ? SNP_DOWN : SNP_INV, 0);
      end
    if (vif.lsu_core_start_req.valid && vif.core_lsu_start_grant) begin
      uop = core.find_live(int'(vif.lsu_core_start_req.rob_tag));
      if (uop != null && !uop.wrong_path && behind_sc.exists(uop.index))
        behind_sc_grant[behind_sc[uop.index]] = cycle;
    end
    if (!done.valid || done.exc) return;
    uop = core.find_live(int'(done.rob_tag));
    if (uop == null || uop.wrong_path || !behind_lr.exists(uop.index)) return;
    behind_inject_at[behind_lr[uop.index]] = cycle + 2;
    release_park(behind_hold_entry, behind_lr[uop.index], cycle + longint'(behind_delay(behind_lr[uop.index])));
  endfunction

  // In each round the held line's snoop must be kept off until the SC's
  // start grant and be judged held, and the snoop behind it must be judged
  // held and answered within the shared register's hold bound (128 cycles,
  // Interface Specification, section 7.1) plus the answer bound from its
  // offer.
  function void check_behind();
    int worst_held = -1;
    int worst_other = -1;
    int rounds = 0;
    foreach (behind_held_line[r]) begin
      int held = -1;
      int other = -1;
      foreach (l2.offer_kept[k]) begin
        if (l2.offer_kept[k].offer_start < behind_inject_at[r]) continue;
        if (held < 0 && l2.offer_kept[k].line == behind_held_line[r]) held = k;
        if (other < 0 && l2.offer_kept[k].line == behind_other_line[r]) other = k;
      end
      if (behind_inject_at[r] < 0 || held < 0 || other < 0) begin
        log.error("behind", $sformatf("round %0d: LR completion or snoop answers not seen (inject %0d)", r,
                                      behind_inject_at[r]));
        continue;
      end
      rounds++;
      begin
        wd_tb_l2_snoop_t first = l2.offer_kept[held];
        wd_tb_l2_snoop_t second = l2.offer_kept[other];
        int              wait_first = l2.offer_kept_wait[held];
        int              wait_second = l2.offer_kept_wait[other];
        $display("measure: round %0d: held line %h refused %0d cycles, accepted %0d, SC start grant %0d, answered %0d cycles after its offer; line %h behind it answered %0d cycles after its offer",
                 r, first.line, first.refused, first.accepted, behind_sc_grant[r], wait_first,
                 second.line, wait_second);
        if (wait_first > worst_held) worst_held = wait_first;
        if (wait_second > worst_other) worst_other = wait_second;
        if (behind_sc_grant[r] < 0 || first.accepted < behind_sc_grant[r])
          log.error("behind", $sformatf("round %0d: snoop of reserved line %h accepted in %0d, before the SC start grant in %0d",
                                        r, first.line, first.accepted, behind_sc_grant[r]));
        if (!first.held)
          log.error("behind", $sformatf("round %0d: snoop of reserved line %h not judged held", r, first.line));
        if (!second.held)
          log.error("behind", $sformatf("round %0d: snoop of line %h queued behind a held snoop not judged held",
                                        r, second.line));
        if (second.accepted <= first.accepted)
          log.error("behind", $sformatf("round %0d: snoop of line %h accepted in %0d, not after the one ahead of it in %0d",
                                        r, second.line, second.accepted, first.accepted));
        if (wait_second > HOLD_WAIT + l2.SNOOP_BOUND)
          log.error("behind", $sformatf("round %0d: snoop of line %h answered %0d cycles after its offer, bound %0d",
                                        r, second.line, wait_second, HOLD_WAIT + l2.SNOOP_BOUND));
      end
    end
    measure("snoop_behind_hold_offer_latency_max_behind", $sformatf("%0d", worst_other));
    measure("snoop_behind_hold_offer_latency_max_reserved", $sformatf("%0d", worst_held));
    expect_at_least("rounds with both snoops answered", rounds, BEHIND_ROUNDS);
  endfunction

  // A reserved line's invalidation with another line's snoop queued right
  // behind it, in BEHIND_ROUNDS rounds. The snoop behind waits for the
  // reservation hold and must be answered within its bound from its offer.
  task test_snoop_behind_hold();
    wd_tb_gen gen = new("snoop_behind_hold");
    watchdog = 100000;
    gen.setup();
    seed_page(gen, LOCK_AREA);
    for (int r = 0; r < BEHIND_ROUNDS; r++) behind_round(gen, r);
    start_block();
    busy_system(0);
    load_program(gen.trace);
    core.issue_delay_pct = 0;
    l2.write_pct = 0;
    ptw.ready_percent = 100;
    l2.offer_keep = 1;
    behind_watch = 1;
    run_program(50000);
    behind_watch = 0;
    check_behind();
    l2.report_offer("snoop_behind_hold");
    finish_counters();
  endtask

  // ==========================================================================
  // Second LR of the reserved line
  // ==========================================================================

  // LR, LR of the same word, SC. The second LR and the SC form a constrained
  // pair, and the second LR finds its line held by the first LR's
  // reservation hold, which it neither restarts nor extends. Condition 1 of
  // the Interface Specification, section 7.1, therefore counts from the
  // first LR. Each park multiply gets its writeback a set time after the LR
  // before it completes, so the SC's start falls about 15 to 50 cycles after
  // the second LR and on either side of the end of the first LR's hold.
  function int second_delay(int round);
    return 10 + 5 * round;
  endfunction

  function void second_round(wd_tb_gen gen, int round);
    logic [63:0] held_va = LOCK_AREA + 64'hc00 + 64'(64 * round) + 64'(8 * (round % 8));
    logic [63:0] paddr;
    int          entry;
    void'(wd_tb_ptw::translate(held_va, paddr));
    second_line.push_back(paddr[43:6]);
    second_lr1_done.push_back(-1);
    second_lr2_done.push_back(-1);
    second_inject_at.push_back(-1);
    second_sc_grant.push_back(-1);
    second_sc_done.push_back(-1);
    second_sc_ok.push_back(0);

    void'(gen.load_address(20, held_va));
    pause(gen);
    entry = gen.lr(23, 20);
    second_lr1[entry] = round;
    entry = hold_commit(gen, BEHIND_PARK);
    second_park1[entry] = round;
    entry = gen.lr(23, 20);
    second_lr2[entry] = round;
    void'(gen.addi(24, 23, 1));
    entry = hold_commit(gen, BEHIND_PARK);
    second_park2[entry] = round;
    entry = gen.sc(25, 20, 24);
    second_sc[entry] = round;
    pause(gen);
  endfunction

  // The park multiply of a round writes back at the given cycle
  function void release_park(int park[int], int round, longint at);
    foreach (core.rob[i])
      if (!core.rob[i].wrong_path && park.exists(core.rob[i].index) && park[core.rob[i].index] == round &&
          !core.rob[i].wb_sent) begin
        core.rob[i].wb_at = at;
        if (core.rob[i].exec_cycle >= 0) core.rob[i].exec_cycle = core.rob[i].wb_at;
      end
  endfunction

  // The invalidation of the line is offered two cycles after the second LR
  // completes, when that LR has set the reservation again, so no snoop is
  // offered when either LR reaches the data cache (condition 3)
  function void observe_second();
    wd_st_done_t done = vif.lsu_core_st_done;
    wd_tb_uop    uop;
    int          round;
    foreach (second_inject_at[r])
      if (second_inject_at[r] == cycle) l2.inject_snoop(second_line[r], SNP_INV, 0);
    if (vif.lsu_core_start_req.valid && vif.core_lsu_start_grant) begin
      uop = core.find_live(int'(vif.lsu_core_start_req.rob_tag));
      if (uop != null && !uop.wrong_path && second_sc.exists(uop.index))
        second_sc_grant[second_sc[uop.index]] = cycle;
    end
    if (!done.valid) return;
    uop = core.find_live(int'(done.rob_tag));
    if (uop == null || uop.wrong_path) return;
    if (second_lr1.exists(uop.index)) begin
      round = second_lr1[uop.index];
      second_lr1_done[round] = cycle;
      release_park(second_park1, round, cycle + SECOND_FIRST);
    end else if (second_lr2.exists(uop.index)) begin
      round = second_lr2[uop.index];
      second_lr2_done[round] = cycle;
      second_inject_at[round] = cycle + 2;
      release_park(second_park2, round, cycle + longint'(second_delay(round)));
    end else if (second_sc.exists(uop.index)) begin
      round = second_sc[uop.index];
      second_sc_done[round] = cycle;
      second_sc_ok[round] = !done.exc && done.data == 0;
    end
  endfunction

  // A round is within the pair's conditions when the SC's start is granted
  // within LRSC_HOLD - 1 cycles of the first LR's completion, less a margin
  // for the LR performing before it completes, and the SC completes within
  // ATOMIC_HOLD cycles of its grant. Such an SC must succeed, and no snoop
  // of its line may be accepted before its start grant. In every round the
  // invalidation must be accepted once the first LR's hold has run out: 2 +
  // LRSC_HOLD cycles after that LR performs, or ATOMIC_HOLD cycles after the
  // third cycle from the SC's start grant when the SC starts inside the
  // hold, plus SECOND_SLACK for the end cycle and snoop ready.
  localparam int SECOND_SLACK = 4;

  function void check_second();
    int in_pair = 0;
    int reached = 0;
    int worst_late = -1000;
    foreach (second_line[r]) begin
      int     snoop = -1;
      longint accepted = -1;
      longint hold_end;
      bit     pair_kept;
      foreach (l2.offer_kept[k])
        if (snoop < 0 && l2.offer_kept[k].line == second_line[r] &&
            l2.offer_kept[k].offer_start >= second_inject_at[r])
          snoop = k;
      if (snoop >= 0) accepted = l2.offer_kept[snoop].accepted;
      if (second_lr1_done[r] < 0 || second_lr2_done[r] < 0 || second_sc_grant[r] < 0 || second_sc_done[r] < 0) begin
        log.error("second", $sformatf("round %0d: LR completions %0d and %0d, SC grant %0d, SC completion %0d",
                                      r, second_lr1_done[r], second_lr2_done[r], second_sc_grant[r],
                                      second_sc_done[r]));
        continue;
      end
      hold_end = second_lr1_done[r] + 2 + LRSC_HOLD;
      if (second_sc_grant[r] <= hold_end && second_sc_grant[r] + 3 + ATOMIC_HOLD > hold_end)
        hold_end = second_sc_grant[r] + 3 + ATOMIC_HOLD;
      pair_kept = second_sc_grant[r] - second_lr1_done[r] <= LRSC_HOLD - 1 - SECOND_MARGIN &&
                  second_sc_done[r] - second_sc_grant[r] <= ATOMIC_HOLD;
      $display("measure: round %0d: line %h, LRs completed %0d and %0d, SC granted %0d (%0d after the first LR, %0d after the second), completed %0d, %s; invalidation offered %0d, accepted %0d, first LR's hold out by %0d",
               r, second_line[r], second_lr1_done[r], second_lr2_done[r], second_sc_grant[r],
               second_sc_grant[r] - second_lr1_done[r], second_sc_grant[r] - second_lr2_done[r],
               second_sc_done[r], second_sc_ok[r] ? "succeeded" : "failed", second_inject_at[r], accepted,
               hold_end);
      if (accepted < 0)
        log.error("second", $sformatf("round %0d: invalidation of line %h offered in %0d never accepted", r,
                                      second_line[r], second_inject_at[r]));
      else begin
        if (accepted - hold_end > worst_late) worst_late = int'(accepted - hold_end);
        if (accepted > hold_end + SECOND_SLACK)
          log.error("second", $sformatf("round %0d: invalidation of line %h accepted in %0d, after the first LR's hold ran out in %0d",
                                        r, second_line[r], accepted, hold_end));
      end
      if (second_sc_grant[r] - second_lr1_done[r] > LRSC_HOLD - 1 &&
          second_sc_grant[r] - second_lr2_done[r] <= LRSC_HOLD - 1 - SECOND_MARGIN)
        reached++;
      if (!pair_kept) continue;
      in_pair++;
      if (accepted >= 0 && accepted < second_sc_grant[r])
        log.error("second", $sformatf("round %0d: invalidation of line %h accepted in %0d, %0d cycles after the first LR completed and before the SC start grant in %0d",
                                      r, second_line[r], accepted, accepted - second_lr1_done[r],
                                      second_sc_grant[r]));
      if (!second_sc_ok[r])
        log.error("second", $sformatf("round %0d: SC of a constrained pair failed, granted %0d cycles after the first LR completed",
                                      r, second_sc_grant[r] - second_lr1_done[r]));
    end
    measure("review_second_lr_accept_after_hold_max", $sformatf("%0d", worst_late));
    expect_at_least("rounds within conditions 1 and 2 of section 7.1", in_pair, SECOND_ROUNDS / 4);
    // These rounds show that the second LR does not extend the hold
    expect_at_least("rounds whose SC starts beyond condition 1 but within it counted from the second LR",
                    reached, SECOND_REACHED);
  endfunction

  task test_second_lr();
    wd_tb_gen          gen = new("review_second_lr");
    wd_tb_second_judge judge = new(log);
    watchdog = 100000;
    gen.setup();
    seed_page(gen, LOCK_AREA);
    for (int r = 0; r < SECOND_ROUNDS; r++) second_round(gen, r);
    foreach (second_sc[entry]) judge.sc_entry[entry] = 1;
    start_block();
    busy_system(0);
    load_program(gen.trace);
    core.judge = judge;
    core.issue_delay_pct = 0;
    l2.write_pct = 0;
    ptw.ready_percent = 100;
    l2.offer_keep = 1;
    second_watch = 1;
    run_program(50000);
    second_watch = 0;
    check_second();
    finish_counters();
  endtask

endclass
