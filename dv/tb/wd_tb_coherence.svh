// ============================================================================
// wd_tb_coherence.svh  Coherence, migration and ordering tests
// ============================================================================

class wd_tb_coherence extends wd_tb_directed;

  localparam logic [63:0] AREA = wd_tb_ptw::RAM_VA + 64'h0004_0000;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "lq_order_four":           test_lq_order(name, 4);
      "lq_order_eight":          test_lq_order(name, 8);
      "upgrade_race":            test_upgrade_race();
      "p2_upgrade_victim":       test_p2_upgrade_victim();
      "p3_store_victim":         test_p3_store_victim();
      "p6_downgrade_putm":       test_p6_downgrade_putm();
      "migration_progress":      test_migration(name, 0);
      "wrong_side_snoops":       test_migration(name, 1);
      "snoop_migrating_claimed": test_snoop_migrating_claimed();
      default:                   super.dispatch(name);
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  task start_gen(wd_tb_gen gen);
    start_block();
    busy_system(0);
  endtask

  task run_loaded(wd_tb_gen gen, longint limit = 300000);
    load_program(gen.trace);
    run_program(limit);
  endtask

  // Loads whose register is never read, so that the second agent may write
  // their doublewords
  function void dead_loads(wd_tb_gen gen, int base, longint offset, int count, int stride = 8);
    for (int i = 0; i < count; i++) void'(gen.load(16 + i % 4, base, offset + stride * i));
  endfunction

  function void snoop_after(wd_tb_gen gen, int entry, logic [63:0] vaddr, int delay, bit down = 0);
    gen.trace.snoop_delay[entry] = delay;
    gen.trace.snoop_line[entry] = line_of(vaddr);
    gen.trace.snoop_down[entry] = down;
  endfunction

  // --------------------------------------------------------------------------
  // Load-queue ordering: performed loads of one line, an invalidation, and
  // commits of one or two loads a cycle from around the invalidation on
  // --------------------------------------------------------------------------

  task test_lq_order(string name, int count);
    wd_tb_gen gen = new(name);
    watchdog = 600000;
    gen.setup();
    void'(gen.load_address(20, AREA));
    for (int round = 0; round < 48; round++) begin
      longint offset = 64 * (round % 16);
      int     entry;

      // Warm the line, so that every load performs within a few cycles
      pause(gen);
      void'(gen.load(16, 20, offset));
      pause(gen);

      // Commit waits for the slow uop; its delay sweeps the first commit
      // across the invalidation
      entry = hold_commit(gen, 16 + round % 24);
      snoop_after(gen, entry, AREA + 64'(offset), 14);
      entry = gen.load(16, 20, offset);
      gen.trace.group_length[entry] = 4;
      for (int i = 1; i < count; i++) void'(gen.load(16 + i % 4, 20, offset + 8 * (i % 8)));
    end
    start_gen(gen);
    core.commit_min = 1;
    core.commit_max = 2;
    core.issue_delay_pct = 0;
    core.strict_replay = 1;
    l2.write_pct = 100;
    run_loaded(gen);
    $display("measure: loads owed a replay %0d, committed inside the allowed cycle %0d, replays %0d, loads marked %0d",
             core.owed_loads, core.owed_committed, core.replays, core.lost_line_loads);
    expect_at_least("loads owed a replay", core.owed_loads, 48 * count / 2);
    expect_at_least("loads checked against second-agent writes", core.agent_loads, 48 * count / 2);
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // GetM upgrade of an S line raced by an invalidation while it is outstanding
  // --------------------------------------------------------------------------

  task test_upgrade_race();
    wd_tb_gen gen = new("upgrade_race");
    watchdog = 800000;
    gen.setup();
    for (int round = 0; round < 48; round++) begin
      logic [63:0] line = AREA + 64'h1000 + 64'(64 * round);
      int          entry;

      // The line is granted in S
      void'(gen.load_address(20, line));
      pause(gen);
      dead_loads(gen, 20, 8, 3, 16);
      pause(gen);

      // Store, which upgrades the line when it drains. The L2 model races
      // most upgrades with an invalidation; every fourth round the test
      // also invalidates the line at a swept delay, often before the GetM.
      entry = gen.store(11, 20, 0);
      if (round % 4 == 3) snoop_after(gen, entry, line, 6 + round % 20);
      void'(gen.addi(21, 21, 1));
      pause(gen);

      // The stored doubleword and the agent's data must both be seen
      void'(gen.load(12, 20, 0));
      dead_loads(gen, 20, 8, 7);
    end
    start_gen(gen);
    l2.grant_e_pct = 0;
    l2.write_pct = 100;
    l2.req_ready_pct = 30;
    l2.race_hint_pct = 70;
    l2.strict_hint = 1;
    core.strict_replay = 1;
    run_loaded(gen);
    $display("measure: GetM with the S hint %0d, of which %0d had lost the line to an invalidation (%0d raced by the L2)",
             l2.hinted, l2.hinted_lost, l2.races);
    expect_at_least("upgrades that carried the S hint", l2.hinted, 10);
    expect_at_least("hinted upgrades that lost the line to an invalidation", l2.hinted_lost, 5);
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // P2: an S line being upgraded is picked as a victim
  // --------------------------------------------------------------------------

  task test_p2_upgrade_victim();
    wd_tb_gen gen = new("p2_upgrade_victim");
    watchdog = 800000;
    gen.setup();
    for (int round = 0; round < 8; round++) begin
      logic [63:0] first = AREA + 64'h1_0000 + 64'(64 * (8 + round));

      // Eight lines of one data-cache set, held in S
      pause(gen);
      void'(gen.load_address(20, first));
      for (int i = 0; i < 8; i++) begin
        void'(gen.load(16 + i % 4, 20, 8));
        move(gen, 20, 4096);
      end
      pause(gen);

      // Upgrades of all eight, then a ninth line of the set while the
      // GetMs wait at the L2
      void'(gen.load_address(20, first));
      for (int i = 0; i < 8; i++) begin
        void'(gen.store(10 + i % 6, 20, 0));
        move(gen, 20, 4096);
      end
      void'(gen.load(16, 20, 8));
      move(gen, 20, 4096);
      void'(gen.load(17, 20, 8));
      pause(gen);

      // Read back
      void'(gen.load_address(20, first));
      for (int i = 0; i < 10; i++) begin
        void'(gen.load(12, 20, 0));
        move(gen, 20, 4096);
      end
    end
    start_gen(gen);
    l2.grant_e_pct = 0;
    l2.getm_extra = 120;
    run_loaded(gen, 600000);
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // P3: a store drains to an E line in the cycle the line leaves by a
  // victim pick, a snoop or a migration read-out
  // --------------------------------------------------------------------------

  task test_p3_store_victim();
    wd_tb_gen gen = new("p3_store_victim");
    watchdog = 1500000;
    gen.setup();
    for (int round = 0; round < 96; round++) begin
      int          kind = round % 3;
      int          gap = (round / 3) % 32;
      logic [63:0] first = AREA + 64'h2_0000 + 64'(64 * (round % 48));
      int          entry;
      pause(gen);
      if (kind == 0) begin
        // Eight E lines of one set, the first the least recently used
        void'(gen.load_address(20, first));
        for (int i = 0; i < 8; i++) begin
          void'(gen.load(16 + i % 4, 20, 8));
          move(gen, 20, 4096);
        end
        pause(gen);
        void'(gen.load(17, 20, 8));
        for (int i = 0; i < gap; i++) void'(gen.addi(21, 21, 1));
        void'(gen.load_address(22, first));
        void'(gen.store(11, 22, 0));
      end else if (kind == 1) begin
        void'(gen.load_address(22, first));
        void'(gen.load(16, 22, 8));
        pause(gen);
        entry = gen.store(11, 22, 0);
        snoop_after(gen, entry, first, gap / 2);
      end else begin
        // The line is on the data-cache side; sp pulls it to the stack cache
        logic [63:0] stack_line = gen.regs[2] - 64'h400 - 64'(64 * (round % 8));
        void'(gen.addi(22, 2, -64'h400 - 64'(64 * (round % 8))));
        void'(gen.load(16, 22, 8));
        pause(gen);
        void'(gen.store(11, 22, 0));
        for (int i = 0; i < gap / 2; i++) void'(gen.addi(21, 21, 1));
        void'(gen.load(17, 2, stack_line - gen.regs[2] + 24));
      end
      pause(gen);
      void'(gen.load(12, 22, 0));
    end
    start_gen(gen);
    l2.grant_e_pct = 100;
    l2.min_latency = 10;
    l2.max_latency = 10;
    l2.write_pct = 100;
    core.strict_replay = 1;
    run_loaded(gen, 1000000);
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // P6: a downgrade finds a dirty victim whose PutM waits behind a busy
  // snoop-response channel
  // --------------------------------------------------------------------------

  task test_p6_downgrade_putm();
    wd_tb_gen gen = new("p6_downgrade_putm");
    watchdog = 1500000;
    gen.setup();
    for (int round = 0; round < 40; round++) begin
      void'(gen.load_address(20, AREA + 64'h3_0000 + 64'(64 * (round % 4))));
      for (int i = 0; i < 12; i++) begin
        void'(gen.store(10 + i % 6, 20, 8 * (i % 8)));
        move(gen, 20, 4096);
      end
    end
    pause(gen);
    for (int set = 0; set < 4; set++) begin
      void'(gen.load_address(20, AREA + 64'h3_0000 + 64'(64 * set)));
      for (int i = 0; i < 12; i++) begin
        void'(gen.load(12, 20, 8 * (i % 8)));
        move(gen, 20, 4096);
      end
    end
    start_gen(gen);
    l2.snoop_pct = 30;
    l2.snoop_free_pct = 0;
    l2.down_m_pct = 100;
    l2.write_pct = 0;
    l2.srsp_ready_pct = 25;
    run_loaded(gen, 1000000);
    $display("measure: dirty lines downgraded and then sent as a clean notice %0d", l2.dirty_downgrade_notices);
    expect_at_least("downgrades answered with data from a waiting PutM", l2.dirty_downgrade_notices, 3);
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // Invalidation between a claimed early read and its commit while the line
  // migrates to the data cache; the second agent writes the line
  // --------------------------------------------------------------------------

  task test_snoop_migrating_claimed();
    wd_tb_gen gen = new("snoop_migrating_claimed");
    watchdog = 800000;
    gen.setup();
    void'(gen.addi(2, 2, -2048));
    for (int round = 0; round < 48; round++) begin
      int          offset = 64 * (round % 24);
      logic [63:0] va = gen.regs[2] + 64'(offset);
      int          entry;

      // The line is warm in the stack cache and no store is in flight
      pause(gen);
      void'(gen.load(16, 2, offset + 8));
      pause(gen);

      // Early read, then another base pulls the line across
      void'(hold_commit(gen, 50));
      void'(gen.load(17, 2, offset));
      void'(gen.addi(20, 2, offset));
      entry = gen.load(18, 20, 16);
      snoop_after(gen, entry, va, round % 16);
      void'(gen.load(19, 2, offset + 24));
    end
    start_gen(gen);
    l2.write_pct = 100;
    core.strict_replay = 1;
    run_loaded(gen, 600000);
    $display("measure: claimed loads owed a replay %0d of %0d owed, replays %0d", core.owed_claimed,
             core.owed_loads, core.replays);
    expect_at_least("claimed early loads met by the invalidation", core.owed_claimed, 24);
    expect_at_least("loads checked against second-agent writes", core.agent_loads, 48);
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // Migration progress: sp-based and other accesses to one line alternate,
  // the first access of each round misses the DTLB and the MSHRs are full
  // --------------------------------------------------------------------------

  // The bound per round adds up the figures of the specification and of
  // this testbench with no overlap: one page walk (walker at most 12 cycles,
  // DTLB wake 2 cycles later), 16 outstanding misses drained by the L2 model
  // (at most 24 cycles of latency and 2 beats, the fills at most 7 cycles
  // each and one at a time), then for each of the 8 accesses one migration
  // (3-cycle coherence lookup, a fill of at most 7 cycles) and the hold of
  // the line until its first waiter completes (a reissue and a 4-cycle hit,
  // taken as 16 cycles with replays), and the commit of 20 uops at one a
  // cycle. That is 14 + 26 + 16 * 7 + 8 * (3 + 7 + 16) + 20 = 380, rounded
  // up to 400. A line that moves back before its first waiter completes can
  // take a round past any bound. Snoops add an L2 round trip per access, so
  // the bound is checked only in the quiet run.
  localparam int ROUND_BOUND = 400;

  task test_migration(string name, bit snoops);
    wd_tb_gen gen = new(name);
    int       first[$];
    int       last[$];
    longint   start[$];
    longint   finish[$];
    int       worst = 0;
    watchdog = 2000000;
    gen.setup();
    for (int round = 0; round < 24; round++) begin
      logic [63:0] page = AREA + 64'h4_0000 + 64'(4096 * round);
      longint      offset = 64 * (round % 32);
      pause(gen);

      // Sixteen misses behind a late base fill the MSHRs
      void'(gen.load_address(21, AREA + 64'h7_0000 + 64'(1024 * round)));
      void'(slow_copy(gen, 22, 21, 4));
      for (int i = 0; i < 16; i++) void'(gen.load(16 + i % 4, 22, 64 * i + 8));

      // A fresh page, so that the first access walks
      void'(gen.load_address(2, page + 64'h800));
      void'(gen.addi(20, 2, offset - 64'h800));
      first.push_back(gen.trace.insns.size());
      void'(gen.load(16, 20, 8));
      void'(gen.load(17, 2, offset - 64'h800 + 16));
      void'(gen.store(10, 20, 0));
      void'(gen.load(18, 2, offset - 64'h800 + 24));
      void'(gen.store(11, 2, offset - 64'h800 + 32));
      void'(gen.load(19, 20, 40));
      void'(gen.load(12, 2, offset - 64'h800));
      void'(gen.load(13, 20, 32));
      last.push_back(gen.trace.insns.size() - 1);
      start.push_back(-1);
      finish.push_back(-1);
    end
    void'(gen.load_address(2, wd_tb_gen::STACK_TOP));
    start_gen(gen);
    if (snoops) begin
      l2.snoop_pct = 20;
      l2.write_pct = 60;
      core.strict_replay = 1;
    end
    load_program(gen.trace);
    core.last_commit_cycle = cycle;
    while (!core.finished() && cycle < 1500000) begin
      step();
      foreach (first[r]) begin
        if (start[r] < 0)
          foreach (core.rob[i])
            if (!core.rob[i].wrong_path && core.rob[i].index == first[r] && core.rob[i].d_cycle >= 0)
              start[r] = core.rob[i].d_cycle;
        if (start[r] >= 0 && finish[r] < 0 && core.next_index > last[r] &&
            (core.rob.size() == 0 || core.rob[0].index > last[r]) && core.presented.size() == 0)
          finish[r] = cycle;
      end
      if (cycle - core.last_commit_cycle > stall_limit) begin
        log.error("watchdog", $sformatf("no commit for %0d cycles, oldest %s", stall_limit,
                                        core.rob.size() > 0 ? core.rob[0].describe() : "none"));
        break;
      end
    end
    repeat (50) step();
    foreach (first[r]) begin
      int cycles = int'(finish[r] - start[r]);
      if (start[r] < 0 || finish[r] < 0) begin
        log.error("progress", $sformatf("round %0d did not complete", r));
        continue;
      end
      if (cycles > worst) worst = cycles;
      if (!snoops && cycles > ROUND_BOUND)
        log.error("progress", $sformatf("round %0d took %0d cycles, bound %0d", r, cycles, ROUND_BOUND));
    end
    measure($sformatf("%s_round_cycles_max", name), $sformatf("%0d", worst));
    finish_counters();
  endtask

endclass
