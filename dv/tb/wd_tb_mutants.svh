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

  // More lines of one stack-cache set than it has ways, touched through s0
  // back to back, half of them stored, so that every pass picks victims while
  // the L2 snoops often and takes its time with snoop responses. The first
  // lines of each pass are then read through a non-stack base, which moves
  // them to the data cache. The other lines are only ever reached through s0,
  // so with the stack cache built each of their evictions is a stack-cache
  // victim. Without it sixteen lines are placed 4 KB apart instead, so that
  // they overflow one data-cache set and the floor counts data-cache victims.
  // Those builds snoop at the rate of the other busy tests and without
  // second-agent writes, because at the stack-cache rate the invalidations
  // emptied the set faster than the slower data-cache passes filled it, and
  // no eviction was seen.
  task test_kill_sc_fill_snoops();
    localparam int MOVED = 3;
    wd_tb_gen    gen = new("kill_sc_fill_snoops");
    logic [63:0] region = wd_tb_ptw::RAM_VA + 64'h000a_0000;
    int          lines = stack_cache ? 12 : 16;
    int          stride = stack_cache ? 2048 : 4096;
    int          victims = 0;
    watchdog = 600000;
    gen.setup();
    for (int k = 0; k < lines * stride / 4096 + 1; k++) seed_page(gen, region + 64'(4096 * k));

    for (int round = 0; round < 12; round++) begin
      logic [63:0] first = region + 64'(64 * (round % 4));
      void'(gen.load_address(8, first));
      for (int i = 0; i < lines; i++) begin
        if ((round + i) % 2 == 0) void'(gen.store(11 + i % 4, 8, 8 * (i % 8)));
        else void'(gen.load(11 + i % 4, 8, 8 * (i % 8)));
        move(gen, 8, stride);
      end
      void'(gen.load_address(20, first));
      for (int i = 0; i < MOVED; i++) begin
        void'(gen.load(15, 20, 8));
        move(gen, 20, stride);
      end
    end

    start_block();
    busy_system(1);
    l2.snoop_pct      = 40;
    l2.snoop_free_pct = 10;
    l2.srsp_ready_pct = 60;
    if (!stack_cache) begin
      l2.snoop_pct = 3;
      l2.write_pct = 0;
    end
    load_program(gen.trace);
    run_program(600000);

    // Evictions of the lines that never leave the stack side
    for (int set = 0; set < 4; set++)
      for (int i = stack_cache ? MOVED : 0; i < lines; i++) begin
        logic [37:0] line = line_of(region + 64'(64 * set + stride * i));
        if (l2.line_evictions.exists(line)) victims += l2.line_evictions[line];
      end
    $display("measure: %0d evictions of the set's lines, %0d in all, %0d snoops answered", victims,
             l2.evictions, l2.snoops_answered);
    expect_at_least(stack_cache ? "stack-cache victims" : "data-cache victims", victims,
                    stack_cache ? 16 : 8);
    expect_at_least("snoops answered", l2.snoops_answered, stack_cache ? 100 : 20);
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
