// ============================================================================
// wd_tb_mutants.svh  Tests added for surviving mutants
// ============================================================================

class wd_tb_mutants extends wd_tb_recovery;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "kill_sc_fill_snoops":  test_kill_sc_fill_snoops();
      "kill_lq_dropped_miss": test_kill_lq_dropped_miss();
      default:                super.dispatch(name);
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Stack-cache fills under snoops
  // --------------------------------------------------------------------------

  // Six lines of one stack-cache set through s0, so every fill past the fourth
  // needs a victim, half of them dirty. The same lines are then read through a
  // non-stack base, which moves them to the data cache, while the L2 snoops
  // often and takes its time with snoop responses.
  task test_kill_sc_fill_snoops();
    wd_tb_gen gen = new("kill_sc_fill_snoops");
    watchdog = 600000;
    gen.setup();
    for (int round = 0; round < 12; round++) begin
      logic [63:0] first = wd_tb_gen::STACK_LOW + 64'(64 * (round % 4));
      void'(gen.load_address(8, first));
      for (int i = 0; i < 6; i++) begin
        if ((round + i) % 2 == 0) void'(gen.store(11 + i % 4, 8, 8 * (i % 8)));
        else void'(gen.load(11 + i % 4, 8, 8 * (i % 8)));
        move(gen, 8, 2048);
      end
      void'(gen.load_address(20, first));
      for (int i = 0; i < 3; i++) begin
        void'(gen.load(15, 20, 8));
        move(gen, 20, 2048);
      end
    end
    start_block();
    busy_system(1);
    l2.snoop_pct      = 40;
    l2.snoop_free_pct = 10;
    l2.srsp_ready_pct = 60;
    load_program(gen.trace);
    run_program(600000);
    expect_at_least("evictions", l2.evictions, 1);
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // Miss of a load squashed in E3
  // --------------------------------------------------------------------------

  // Each wrong path starts with a back-end load of a cold stack line through
  // a copy of sp, and the recovery is placed 0 to 4 cycles after that load
  // issues, so some rounds squash it in E3 after its read went out. The
  // first correct-path load reads the same line through sp. It takes the
  // squashed load's queue entry and needs the line on the stack side, so a
  // miss that still names the entry as its waiter holds the line from it.
  task test_kill_lq_dropped_miss();
    wd_tb_gen gen = new("kill_lq_dropped_miss");
    watchdog = 400000;
    setup_program(gen);

    // Fresh lines from sp down, then from s0 set 2 KB below sp
    for (int round = 0; round < 60; round++) begin
      wd_tb_gen wrong = new("wrong");
      int       base = round < 30 ? 2 : 8;
      longint   offset = -128 - 64 * (round % 30);
      int       branch;
      if (round == 30) void'(gen.addi(8, 2, -2048));
      void'(gen.load(17, 20, 8 * (round % 32)));
      branch = gen.branch();
      wrong.regs = gen.regs;
      wrong.pc = gen.pc;
      void'(wrong.alu("or", 22, base, base));
      void'(wrong.load(18, 22, offset));
      void'(wrong.alu("add", 19, 18, 17));
      gen.trace.wrong_path[branch] = wrong.trace.insns;
      gen.trace.mispredict[branch] = 0;
      void'(gen.load(16, base, offset + 8 * (round % 8)));
      void'(gen.alu("add", 24, 16, 17));
      void'(gen.store(24, base, offset));
    end
    plan.delete();
    add_plan(TRIG_ISSUE_LOAD, 0, 4);
    start_run(gen);
    l2.snoop_pct = 0;
    end_run("kill_lq_dropped_miss");
    expect_at_least("recoveries", recover_cycles.size(), 60);
    expect_at_least("issue-load trigger fired", fired[TRIG_ISSUE_LOAD], 50);
    finish_counters();
  endtask

endclass
