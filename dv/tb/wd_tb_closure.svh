// ============================================================================
// wd_tb_closure.svh  Coverage closure tests
// ============================================================================

class wd_tb_closure extends wd_tb_streams;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "amo_kinds":     test_amo_kinds();
      "base_restore":  test_base_restore();
      "base_flush":    test_base_flush();
      "sc_paths":      test_sc_paths();
      "and_idioms":    test_and_idioms();
      "ctrl_writes":   test_ctrl_writes();
      "nc_early":      test_nc_early();
      "wb_snoops":     test_wb_snoops();
      "atomic_mshr":   test_atomic_mshr();
      "drain_on_fill": test_drain_on_fill();
      "atomic_on_fill": test_atomic_on_fill();
      "atomic_join_wake": test_atomic_join_wake();
      default:         super.dispatch(name);
    endcase
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function void seed_word(wd_tb_gen gen, logic [63:0] address, logic [63:0] value);
    gen.memory.write_word(address, value);
    gen.trace.initial_memory.write_word(address, value);
  endfunction

  function void expect_recoveries(int low);
    expect_at_least("recoveries", core.recoveries, low);
  endfunction

  // ==========================================================================
  // Every AMO function, word and doubleword, on lines in each state
  // ==========================================================================

  // Operands mix signs and magnitudes so that every min and max picks each
  // side, both as a signed and as an unsigned compare, in both widths.
  task test_amo_kinds();
    wd_tb_gen    gen = new("amo_kinds");
    string       ops[9] = '{"amoswap", "amoadd", "amoxor", "amoand", "amoor", "amomin", "amomax",
                            "amominu", "amomaxu"};
    logic [63:0] values[8] = '{64'h0000_0000_0000_0001, 64'hffff_ffff_ffff_fffe,
                              64'h8000_0000_0000_0000, 64'h7fff_ffff_ffff_ffff,
                              64'h0000_0000_8000_0001, 64'hffff_ffff_7fff_fff0,
                              64'h1234_5678_9abc_def0, 64'h0000_0000_0000_0000};
    logic [63:0] region = wd_tb_gen::HEAP + 64'h1000;
    logic [63:0] pool = wd_tb_gen::HEAP + 64'h3c00;
    int          amos = 0;
    watchdog = 600000;
    gen.setup();
    for (int i = 0; i < 64; i++) seed_word(gen, pool + 64'(8 * i), values[i % 8] ^ 64'(i / 8 << 3));
    void'(gen.load_address(25, pool));

    foreach (ops[k]) begin
      for (int size = 2; size <= 3; size++) begin
        for (int place = 0; place < 4; place++) begin
          int          round = 8 * k + 4 * (size - 2) + place;
          logic [63:0] line = region + 64'(64 * round);
          int          offset = size == 2 ? 4 * (round % 2) + 8 * (round % 3) : 8 * (round % 4);

          // Memory and operand values from the pool
          seed_word(gen, line + 64'(offset & ~7), values[(round + 3) % 8] ^ {32'h0, 32'(round)});
          void'(gen.load(21, 25, 8 * ((5 * round + 1) % 64)));
          void'(gen.load_address(20, line + 64'(offset)));

          // Line absent, clean (E or S), dirty in the data cache, or dirty in
          // the stack cache through an sp store of the same line
          case (place)
            1: void'(gen.load(22, 20, -offset + 56));
            2: void'(gen.store(21, 20, -offset + 48));
            3: begin
              logic [63:0] slot = wd_tb_gen::STACK_TOP - 64'h400 - 64'(64 * (round % 16)) +
                                  64'(offset);
              void'(gen.load_address(20, slot));
              void'(gen.addi(24, 2, longint'(slot - gen.regs[2]) - offset + 40));
              void'(gen.store(21, 24, 0));
            end
            default: ;
          endcase

          void'(gen.amo(ops[k], 22, 20, 21, size));
          amos++;
          void'(gen.load(23, 20, 0, size, round % 2));
          void'(gen.load(23, 20, -(offset % 8), 3));
          if (round % 5 == 0) begin
            void'(gen.amo(ops[k], 26, 20, 22, size));
            amos++;
            void'(gen.load(23, 20, 0, size, 1));
          end
        end
      end
    end

    // Back to back on one word, and one with the result as the next operand
    void'(gen.load_address(20, region + 64'h1000));
    foreach (ops[k]) begin
      void'(gen.load(21, 25, 8 * k));
      void'(gen.amo(ops[k], 22, 20, 21, 3));
      void'(gen.amo(ops[(k + 4) % 9], 21, 20, 22, 2));
      amos += 2;
    end
    void'(gen.load(23, 20, 0));
    run_gen(gen, 600000);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    $display("measure: %0d AMOs", amos);
    finish_counters();
  endtask

  // ==========================================================================
  // Base restores after recovery, each base in each state
  // ==========================================================================

  // A mispredicted branch whose wrong path rewrites every base. The branch
  // resolves after delay cycles.
  function int clobber_branch(wd_tb_gen gen, int delay, bit loads);
    wd_tb_gen wrong = new("wrong");
    int       entry = gen.branch();
    int       bases[4] = '{2, 8, 3, 4};
    gen.trace.insns[entry].wb_delay = delay;
    wrong.regs = gen.regs;
    wrong.pc = gen.pc;
    foreach (bases[i]) begin
      if (loads && i % 2 == 1) void'(wrong.load(bases[i], 10, 8 * i));
      else void'(wrong.addi(bases[i], bases[i], 64 + 16 * i));
    end
    void'(wrong.alu("mul", 3, 3, 2));
    void'(wrong.addi(2, 2, -16));
    if (loads) void'(wrong.load(11, 10, 16));
    gen.trace.wrong_path[entry] = wrong.trace.insns;
    gen.trace.mispredict[entry] = 2;
    return entry;
  endfunction

  // Loads through every base after a recovery, checked by the core model
  function void use_bases(wd_tb_gen gen, int round);
    void'(gen.load(10, 2, -8 * (1 + round % 8)));
    void'(gen.load(11, 8, -16 - 8 * (round % 4)));
    void'(gen.load(12, 3, 8 * (round % 32) - 256));
    void'(gen.load(13, 4, 8 * (round % 16)));
    void'(gen.addi(14, 3, 16));
    void'(gen.load(15, 14, 0));
  endfunction

  task test_base_restore();
    wd_tb_gen    gen = new("base_restore");
    int          bases[4] = '{2, 8, 3, 4};
    logic [63:0] saves = wd_tb_gen::GLOBALS + 64'h100;
    int          branches = 0;
    watchdog = 800000;

    // UNKNOWN: checkpoints taken after reset, before any base is written
    gen.seed_memory();
    void'(clobber_branch(gen, 12, 0));
    void'(clobber_branch(gen, 30, 1));
    branches += 2;

    // A load through the restored UNKNOWN sp, whose reset value 0 is unmapped
    void'(gen.load_fault(10, 2, 64, 13));
    void'(gen.load_address(2, wd_tb_gen::STACK_TOP));
    void'(clobber_branch(gen, 20, 0));
    branches++;
    void'(gen.load_address(3, wd_tb_gen::GLOBALS));
    void'(gen.load_address(4, wd_tb_gen::THREAD));
    void'(gen.addi(8, 2, 0));
    void'(gen.load_address(10, wd_tb_gen::HEAP));
    for (int r = 11; r < 16; r++) void'(gen.addi(r, 10, 8 * r));

    // Warm the lines the rounds use
    pause(gen);
    use_bases(gen, 0);
    for (int i = 0; i < 4; i++) void'(gen.store(bases[i], 3, 64'(saves - wd_tb_gen::GLOBALS) + 8 * i));

    for (int round = 0; round < 24; round++) begin
      int late = round % 3;

      // KNOWN in the checkpoint
      void'(clobber_branch(gen, 10 + 4 * late, round % 2));
      branches++;
      use_bases(gen, round);

      // PENDING on a load of each base's own value, resolving before the
      // recovery, in the recovery's neighbourhood or after it
      void'(gen.load(4, 3, 64'(saves - wd_tb_gen::GLOBALS) + 24));
      void'(gen.load(8, 3, 64'(saves - wd_tb_gen::GLOBALS) + 8));
      void'(gen.load(2, 3, 64'(saves - wd_tb_gen::GLOBALS)));
      void'(slow_copy(gen, 3, 3, 6 + 10 * late));
      void'(clobber_branch(gen, 8 + 6 * late, round % 2 == 0));
      branches++;
      use_bases(gen, round + 1);

      // PENDING through a copy of a pending base, with a delta
      void'(gen.load(2, 3, 64'(saves - wd_tb_gen::GLOBALS)));
      void'(gen.addi(2, 2, -32));
      void'(gen.addi(8, 2, 32));
      void'(slow_copy(gen, 4, 4, 20));
      void'(gen.addi(4, 4, 8));
      void'(clobber_branch(gen, 6 + 12 * late, 1));
      branches++;
      void'(gen.addi(2, 2, 32));
      void'(gen.addi(4, 4, -8));
      use_bases(gen, round + 2);
    end
    run_gen(gen, 800000);
    expect_recoveries(branches);
    finish_counters();
  endtask

  // ==========================================================================
  // Full flushes with every base changed since the last flush
  // ==========================================================================

  task test_base_flush();
    wd_tb_gen gen = new("base_flush");
    int       bases[4] = '{2, 8, 3, 4};
    int       flushes = 0;
    watchdog = 600000;
    gen.setup();
    use_bases(gen, 0);
    for (int round = 0; round < 24; round++) begin
      int entry;
      foreach (bases[i]) begin
        if ((round + i) % 3 == 0) void'(gen.addi(bases[i], bases[i], 16 - 32 * (round % 2)));
        else if ((round + i) % 3 == 1) void'(slow_copy(gen, bases[i], bases[i], 4 + round % 8));
        else begin
          void'(gen.store(bases[i], 3, 8 * i + 512));
          void'(gen.load(bases[i], 3, 8 * i + 512));
        end
      end
      entry = gen.addi(16, 0, round);
      gen.trace.flush_at_commit[entry] = 1;
      flushes++;
      use_bases(gen, round);
      entry = gen.load(17, 3, 8 * (round % 8) + 512);
      if (round % 2 == 1) gen.trace.flush_at_commit[entry] = 1;
      flushes += round % 2;
      use_bases(gen, round + 5);
    end
    run_gen(gen);
    expect_at_least("full flushes", core.flushes, flushes);
    finish_counters();
  endtask

  // ==========================================================================
  // LR and SC: failure without a reservation, success after own accesses
  // ==========================================================================

  // The reservation is cleared only by SC, a snoop invalidation and an
  // eviction, so own stores and AMOs between LR and SC leave it held.
  task test_sc_paths();
    wd_tb_gen gen = new("sc_paths");
    int       fails = 0;
    watchdog = 600000;
    gen.setup();
    for (int round = 0; round < 32; round++) begin
      logic [63:0] target = wd_tb_gen::HEAP + 64'h2800 + 64'(64 * (round % 24)) + 64'(8 * (round % 3));
      int          size = round % 2 == 0 ? 3 : 2;
      void'(gen.load_address(20, target));
      void'(gen.load(21, 10, 8 * (round % 16)));
      case (round % 6)
        0: begin
          void'(gen.sc(22, 20, 21, size));
          fails++;
        end
        1: begin
          void'(gen.lr(22, 20, size));
          void'(gen.sc(23, 20, 21, size));
          void'(gen.sc(23, 20, 22, size));
          fails++;
        end
        2: begin
          void'(gen.lr(22, 20, size));
          void'(gen.store(21, 20, 8 - 16 * (round % 2)));
          void'(gen.sc(23, 20, 21, size));
        end
        3: begin
          void'(gen.lr(22, 20, size));
          void'(gen.amo_add(23, 20, 21));
          void'(gen.sc(23, 20, 22, size));
        end
        4: begin
          void'(slow_copy(gen, 24, 20, 12));
          void'(gen.lr(22, 24, size));
          void'(gen.load(23, 24, 0, size));
          void'(gen.sc(23, 24, 21, size));
        end
        default: begin
          void'(gen.lr(22, 20, size));
          void'(gen.lr(22, 20, 3));
          void'(gen.sc(23, 20, 21, 3));
          void'(gen.sc(23, 20, 21, size));
          fails++;
        end
      endcase
      void'(gen.load(25, 20, 0, size));
    end
    run_gen(gen, 600000);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    $display("measure: %0d SC expected to fail", fails);
    finish_counters();
  endtask

  // ==========================================================================
  // and with x0 gives KNOWN zero, any other and its own tag
  // ==========================================================================

  task test_and_idioms();
    wd_tb_gen gen = new("and_idioms");
    watchdog = 300000;
    gen.setup();
    for (int round = 0; round < 24; round++) begin
      int entry;
      entry = gen.alu("and", 20, 10 + round % 6, 0);
      if (round % 4 == 0) gen.trace.group_length[entry] = 4;
      void'(gen.alu("and", 21, 0, 11));
      void'(gen.addi(22, 20, 8 * round));
      void'(gen.addi(23, 21, -8 * round));
      void'(gen.alu("and", 24, 10, 11 + round % 5));
      void'(gen.load(25, 24, 8 * (round % 16)));
      void'(gen.addi(26, 24, 16));
      void'(gen.load(27, 26, 0));
      void'(gen.alu("and", 2, 2, 0));
      void'(gen.alu("or", 2, 10, 0));
      void'(gen.addi(2, 2, 64'(512 + 16 * round)));
      void'(gen.load(12, 2, 8));
      void'(gen.store(12, 2, 16));
      void'(gen.load(13, 2, 16));
    end
    void'(gen.load_address(2, wd_tb_gen::STACK_TOP));
    run_gen(gen);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    finish_counters();
  endtask

  // ==========================================================================
  // CTRL writes: early issue disabled, counters cleared
  // ==========================================================================

  task test_ctrl_writes();
    wd_tb_gen    gen = new("ctrl_writes");
    logic [63:0] value;
    watchdog = 300000;
    gen.setup();
    for (int i = 0; i < 64; i++) begin
      void'(gen.load(10 + i % 4, 2, -8 * (1 + i % 32)));
      void'(gen.load(14, 8, -16 - 8 * (i % 8)));
      if (i % 8 == 0) void'(gen.store(11, 2, -256));
    end

    // Early issue off before the first group reaches its claim: every
    // resolved load is dropped
    start_block();
    busy_system(0);
    load_program(gen.trace);
    core.early_enabled = 0;
    write_register(8'h00, 64'h6);
    run_program(200000);
    read_register(8'h00, value);
    if (value[0] !== 1'b0) log.error("test", $sformatf("CTRL reads %h after clearing EARLY_EN", value));
    read_counters();
    report_counters();
    if (core.claims != 0) log.error("test", $sformatf("%0d claims with EARLY_EN clear", core.claims));
    if (counters["DROP_DISABLED"] == 0 || counters["CLAIM"] != 0)
      log.error("test", $sformatf("DROP_DISABLED %0d, CLAIM %0d with EARLY_EN clear",
                                  counters["DROP_DISABLED"], counters["CLAIM"]));

    // Counters clear on CNT_CLEAR, which reads as zero
    write_register(8'h00, 64'hf);
    read_register(8'h00, value);
    if (value !== 64'h7) log.error("test", $sformatf("CTRL reads %h after CNT_CLEAR", value));
    read_counters();
    foreach (counters[name])
      if (!(name inside {"CTRL", "CONFIG", "BUSERR_STATUS", "BUSERR_ADDR"}) && counters[name] != 0)
        log.error("test", $sformatf("%s is %0d after CNT_CLEAR", name, counters[name]));
  endtask

  // ==========================================================================
  // Early loads to device memory are dropped as non-cacheable
  // ==========================================================================

  task test_nc_early();
    wd_tb_gen    gen = new("nc_early");
    logic [63:0] io = wd_tb_ptw::IO_VA + 64'h800;
    watchdog = 400000;
    gen.setup();
    for (logic [63:0] a = wd_tb_ptw::IO_VA; a < wd_tb_ptw::IO_VA + 64'h1000; a += 8)
      seed_word(gen, a, {32'($urandom()), 32'($urandom())});
    void'(gen.load_address(20, io));
    for (int round = 0; round < 16; round++) begin
      pause(gen);
      void'(gen.load(10, 20, 8 * round));
      void'(gen.load(11, 20, 8 * round + 64, round % 4, round % 2));
      void'(gen.load(12, 2, -8));
      void'(gen.load(13, 20, 8 * round + 128));
    end

    // s0 is tracked in every build, so the reduced tracking builds see the
    // same drops through it
    void'(gen.load_address(8, io + 64'h400));
    for (int round = 0; round < 16; round++) begin
      pause(gen);
      void'(gen.load(10, 8, 8 * round));
      void'(gen.load(11, 8, 8 * round + 64, round % 4, round % 2));
      void'(gen.load(12, 2, -8));
    end
    void'(gen.addi(8, 2, 0));
    void'(gen.load(13, 8, -16));
    run_gen(gen);
    finish_counters();
    if (counters["DROP_NONCACHE"] == 0)
      log.error("test", "no early load to device memory was dropped as non-cacheable");
  endtask

  // ==========================================================================
  // Snoops of lines waiting in or leaving the writeback buffer
  // ==========================================================================

  // Dirty lines of one data-cache set are evicted while the snoop-response
  // channel is mostly not ready and the L2 snoops held lines often.
  task test_wb_snoops();
    wd_tb_gen    gen = new("wb_snoops");
    logic [63:0] region = wd_tb_ptw::RAM_VA + 64'h0004_0000;
    watchdog = 800000;
    gen.setup();
    for (int k = 0; k < 24; k++) seed_page(gen, region + 64'(4096 * k));
    void'(gen.load_address(20, region));
    for (int round = 0; round < 40; round++) begin
      for (int k = 0; k < 24; k++) begin
        void'(gen.load_address(21, region + 64'(4096 * ((k * 7 + round) % 24)) + 64'(64 * (round % 2))));
        void'(gen.store(10 + k % 4, 21, 8 * (k % 8)));
        if (k % 3 == 0) void'(gen.load(14, 21, 8 * ((k + 1) % 8)));
      end
    end
    start_block();
    busy_system(0);
    l2.snoop_pct = 60;
    l2.snoop_free_pct = 0;
    l2.down_m_pct = 0;
    l2.srsp_ready_pct = 15;
    l2.evict_ack_min = 20;
    load_program(gen.trace);
    run_program(800000);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    finish_counters();
  endtask

  // ==========================================================================
  // Atomics that find every MSHR busy, and atomics failed by the L2
  // ==========================================================================

  // In a failing round the younger accesses of the atomic's line go through
  // x28, which waits for the atomic's rd. A load issued ahead of the atomic
  // could otherwise take the line's one error response, and the atomic would
  // then miss afresh and perform. The L2 side checks that the error went to
  // the atomic's own GetM.
  task test_atomic_mshr();
    wd_tb_gen    gen = new("atomic_mshr");
    logic [63:0] region = wd_tb_ptw::RAM_VA + 64'h0006_0000;
    logic [63:0] atomics = wd_tb_gen::HEAP + 64'h2000;
    logic [37:0] error_lines[$];
    int          faults = 0;
    watchdog = 800000;
    gen.setup();
    for (int k = 0; k < 8; k++) seed_page(gen, region + 64'(4096 * k));
    void'(gen.load_address(20, region));
    for (int round = 0; round < 16; round++) begin
      logic [63:0] target = atomics + 64'(64 * round);
      bit          fails = round % 4 == 3;
      void'(gen.load_address(21, target));
      pause(gen);

      // The atomic waits on a long producer while younger loads miss on
      // fresh lines and take every MSHR
      void'(hold_commit(gen, 60));
      if (fails) begin
        l2.error_count[line_of(target)] = 1;
        error_lines.push_back(line_of(target));
        void'(atomic_fault(gen, "amo", "amoor.d", 22, 21, 11, 3, 7));
        void'(gen.alu("sub", 27, 22, 22));
        void'(gen.alu("add", 28, 21, 27));
        faults++;
      end else if (round % 4 == 2) void'(gen.sc(22, 21, 11));
      else void'(gen.amo_add(22, 21, 11));
      for (int k = 0; k < 24; k++) begin
        void'(gen.load_address(26, region + 64'(4096 * (k % 8)) + 64'(64 * (k / 8 + 3 * round))));
        void'(gen.load(12 + k % 4, 26, 8 * (round % 8)));
      end
      void'(gen.load(16, fails ? 28 : 21, 0));
    end
    run_gen(gen, 800000);
    expect_at_least("faults checked", core.exceptions_checked, faults);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size() - faults);

    // Exactly one error on each failing line, taken by a GetM
    foreach (error_lines[i]) begin
      if (!l2.error_ops.exists(error_lines[i]) || l2.error_ops[error_lines[i]].size() != 1)
        log.error("test", $sformatf("line %h: %0d error responses, expected 1", error_lines[i],
                                    l2.error_ops.exists(error_lines[i]) ?
                                    l2.error_ops[error_lines[i]].size() : 0));
      else if (l2.error_ops[error_lines[i]][0] != L2_GETM)
        log.error("test", $sformatf("line %h: error taken by %s, expected the atomic's GetM",
                                    error_lines[i], l2.error_ops[error_lines[i]][0].name()));
    end
    $display("measure: %0d atomics failed by the L2, %0d error responses", faults, l2.errors_sent);
    finish_counters();
  endtask

  // ==========================================================================
  // Store drains that meet the fill of a younger load's miss
  // ==========================================================================

  // A younger load misses first, and the older store, held at commit for a
  // swept number of cycles, drains into the same line around its fill. The
  // L2 latency is fixed so that each hold gives its own meeting cycle. A hold
  // writes back no earlier than D+6, as a uop that executes after dispatch.
  task test_drain_on_fill();
    wd_tb_gen    gen = new("drain_on_fill");
    logic [63:0] region = wd_tb_ptw::RAM_VA + 64'h0006_0000;
    int          stores = 0;
    watchdog = 800000;
    gen.setup();
    for (int k = 0; k < 8; k++) seed_page(gen, region + 64'(4096 * k));
    for (int hold = 0; hold < 64; hold++) begin
      for (int side = 0; side < 2; side++) begin
        logic [63:0] line = region + 64'(64 * (2 * hold + side));
        void'(gen.load_address(20, line));
        pause(gen);
        void'(hold_commit(gen, 6 + hold));
        void'(gen.store(10 + side, 20, 8 * side));
        void'(gen.load(14, 20, 32 + 8 * side));
        void'(gen.load(15, 20, 8 * side, 3, 1));
        stores++;
      end
    end
    start_block();
    busy_system(0);
    l2.min_latency = 12;
    l2.max_latency = 12;
    load_program(gen.trace);
    run_program(800000);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    $display("measure: %0d stores drained against fills", stores);
    finish_counters();
  endtask

  // An atomic held at its start for a swept number of cycles finds its line
  // in the MSHR of a younger load's miss, around the fill. Every second
  // atomic is an SC after an LR of the same line.
  task test_atomic_on_fill();
    wd_tb_gen    gen = new("atomic_on_fill");
    logic [63:0] region = wd_tb_ptw::RAM_VA + 64'h0007_0000;
    int          atomics = 0;
    watchdog = 800000;
    gen.setup();
    for (int k = 0; k < 8; k++) seed_page(gen, region + 64'(4096 * k));
    for (int hold = 0; hold < 64; hold++) begin
      for (int side = 0; side < 2; side++) begin
        logic [63:0] line = region + 64'(64 * (2 * hold + side));
        void'(gen.load_address(20, line + 64'(8 * side)));
        pause(gen);
        void'(hold_commit(gen, 6 + hold));
        if (side == 0) void'(gen.amo_add(22, 20, 11));
        else begin
          void'(gen.lr(22, 20));
          void'(gen.load(14, 20, 48));
          void'(gen.sc(23, 20, 11));
        end
        void'(gen.load(14, 20, 32 - 8 * side));
        void'(gen.load(15, 20, 0));
        atomics++;
      end
    end
    start_block();
    busy_system(0);
    l2.min_latency = 12;
    l2.max_latency = 12;
    load_program(gen.trace);
    run_program(800000);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    $display("measure: %0d atomics started against fills", atomics);
    finish_counters();
  endtask

  // ==========================================================================
  // Atomics that join an MSHR in the cycle it wakes
  // ==========================================================================

  // The data cache registers its atomic response, so the MSHR an atomic
  // joins can wake in the cycle the response arrives. A younger load opens
  // the MSHR and the atomic, held at its start for a swept number of cycles,
  // misses into it. A data-cache fill holds the shared pipe until the
  // install, so the first kind of round fails the line at the L2 instead and
  // the second sends the load through s0, whose fill goes to the stack cache
  // when it is built.
  task test_atomic_join_wake();
    wd_tb_gen    gen = new("atomic_join_wake");
    logic [63:0] region = wd_tb_ptw::RAM_VA + 64'h0008_0000;
    logic [37:0] error_lines[$];
    int          cleared = 0;
    watchdog = 800000;
    gen.setup();
    for (int k = 0; k < 8; k++) seed_page(gen, region + 64'(4096 * k));
    for (int hold = 0; hold < 48; hold++) begin
      for (int kind = 0; kind < 2; kind++) begin
        logic [63:0] line = region + 64'(64 * (2 * hold + kind));
        void'(gen.load_address(20, line));
        if (kind == 1) void'(gen.addi(8, 20, 0));
        pause(gen);
        void'(hold_commit(gen, 6 + hold));
        if (kind == 0) begin
          // Two errors cover the load's request and a request of the atomic
          // that missed alone
          l2.error_count[line_of(line)] = 2;
          error_lines.push_back(line_of(line));
          void'(atomic_fault(gen, "amo", "amoadd.d", 22, 20, 11, 3, 7));
          void'(gen.load(14, 20, 32));
        end else begin
          void'(gen.amo_add(22, 20, 11));
          void'(gen.load(14, 8, 32));
        end
      end
    end

    // The load runs again after the atomic's trap, so an error the atomic
    // did not take is withdrawn once the trap has committed
    fork
      while (cleared < error_lines.size()) begin
        @(posedge vif.clk_i);
        while (cleared < core.exceptions_checked && cleared < error_lines.size()) begin
          l2.error_count.delete(error_lines[cleared]);
          cleared++;
        end
      end
    join_none

    // No decode bubble, issue delay or start-grant delay, so that each hold
    // moves the atomic by exactly one cycle
    start_block();
    busy_system(0);
    core.bubble_pct = 0;
    core.issue_delay_pct = 0;
    core.grant_delay_max = 0;
    l2.min_latency = 12;
    l2.max_latency = 12;
    load_program(gen.trace);
    run_program(800000);
    expect_at_least("faults checked", core.exceptions_checked, error_lines.size());
    expect_at_least("uops committed", core.committed, gen.trace.insns.size() - error_lines.size());
    finish_counters();
  endtask

endclass
