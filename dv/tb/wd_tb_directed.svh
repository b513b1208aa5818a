// ============================================================================
// wd_tb_directed.svh  Directed top-level tests from the review
// ============================================================================

class wd_tb_directed extends wd_tb_tests;

  localparam logic [63:0] RAM_OFFSET = wd_tb_ptw::RAM_PA - wd_tb_ptw::RAM_VA;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "sfence_remap":                test_sfence_remap();
      "l2_error_fill":               test_l2_error_fill();
      "fed_overflow_recover":        test_fed_overflow_recover();
      "snoop_burst":                 test_snoop_burst(0);
      "snoop_burst_offer":           test_snoop_burst(1);
      "throughput":                  test_throughput();
      "lrsc_migration":              test_lrsc_migration();
      "amo_after_store":             test_amo_after_store();
      "amo_start_grant":             test_amo_start_grant();
      "evict_then_miss":             test_evict_then_miss();
      "forward_bytes":               test_forward_bytes();
      "misaligned_cross":            test_misaligned_cross();
      "page_faults":                 test_page_faults();
      "store_load_replay":           test_store_load_replay();
      "snoop_replay":                test_snoop_replay();
      "early_over_misaligned_store": test_early_over_misaligned_store();
      "dcache_hit_latency":          test_dcache_hit_latency();
      "snoop_migrating_early":       test_snoop_migrating_early();
      "recovery_branch_commits":     test_recovery_branch_commits();
      default:                       super.dispatch(name);
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------

  function void measure(string name, string value);
    $display("MEASURE %s %s", name, value);
  endfunction

  static function logic [37:0] line_of(logic [63:0] vaddr);
    logic [63:0] paddr;
    void'(wd_tb_ptw::translate(vaddr, paddr));
    return paddr[43:6];
  endfunction

  // A copy through mul by one: rd stays PENDING until the late writeback
  function int slow_copy(wd_tb_gen gen, int rd, int rs, int delay);
    int entry;
    if (gen.regs[5] != 1) void'(gen.addi(5, 0, 1));
    entry = gen.alu("mul", rd, rs, 5);
    gen.trace.insns[entry].wb_delay = delay;
    return entry;
  endfunction

  // A long-latency uop that holds commit back
  function int hold_commit(wd_tb_gen gen, int delay);
    int entry = gen.alu("mul", 31, 31, 0);
    gen.trace.insns[entry].wb_delay = delay;
    return entry;
  endfunction

  // 64-bit constant through a memory word, since addi and lui give 32 bits
  function void constant(wd_tb_gen gen, int rd, logic [63:0] value, logic [63:0] slot);
    gen.memory.write_word(slot, value);
    gen.trace.initial_memory.write_word(slot, value);
    void'(gen.load_address(rd, slot));
    void'(gen.load(rd, rd, 0));
  endfunction

  function void move(wd_tb_gen gen, int rd, longint delta);
    while (delta != 0) begin
      longint step = delta > 2032 ? 2032 : delta < -2032 ? -2032 : delta;
      void'(gen.addi(rd, rd, step));
      delta -= step;
    end
  endfunction

  function void pause(wd_tb_gen gen);
    gen.trace.pause_before[gen.trace.insns.size()] = 1;
  endfunction

  function void seed_page(wd_tb_gen gen, logic [63:0] vaddr);
    for (logic [63:0] a = vaddr; a < vaddr + 4096; a += 8) begin
      logic [63:0] value = {32'($urandom()), 32'($urandom())};
      gen.memory.write_word(a, value);
      gen.trace.initial_memory.write_word(a, value);
    end
  endfunction

  task run_gen(wd_tb_gen gen, longint limit = 200000);
    start_block();
    busy_system(0);
    load_program(gen.trace);
    run_program(limit);
  endtask

  task finish_counters();
    read_counters();
    report_counters();
  endtask

  // A test whose subject is not built still runs, and the core model checks
  // the rule that replaces it on every claim and result
  function void note_absent(string subject);
    string rule = subject == "FED" ? "no claim with an older store in flight" :
                  "sp and s0 loads go to the data cache, no early-port result";
    $display("measure: %s not built, checked instead: %s (%0d claims, %0d results)", subject, rule,
             core.claims, core.results);
  endfunction

  function void expect_at_least(string what, int value, int low);
    if (value < low) log.error("test", $sformatf("%s: %0d, expected at least %0d", what, value, low));
  endfunction

  // --------------------------------------------------------------------------
  // R3 and S4: PTE store, sfence.vma, then the new mapping
  // --------------------------------------------------------------------------

  task test_sfence_remap();
    wd_tb_gen    gen = new("sfence_remap");
    logic [63:0] page_a = wd_tb_ptw::RAM_VA + 64'h000e_1000;
    logic [63:0] page_b = wd_tb_ptw::RAM_VA + 64'h000e_2000;
    logic [63:0] page_c = wd_tb_ptw::RAM_VA + 64'h000e_3000;
    logic [63:0] targets[4] = '{page_b, page_c, page_a, page_b};
    logic [63:0] window = wd_tb_ptw::REMAP_VA;
    logic [63:0] pte_va = wd_tb_ptw::REMAP_PTE;
    watchdog = 400000;
    gen.setup();
    seed_page(gen, page_a);
    seed_page(gen, page_b);
    seed_page(gen, page_c);
    gen.memory.write_word(pte_va, wd_tb_ptw::pte_of(page_a + RAM_OFFSET, wd_tb_ptw::PTE_FLAGS));
    gen.trace.initial_memory.write_word(pte_va, gen.memory.read_word(pte_va));
    gen.remap[window] = page_a;
    wd_tb_ptw::remap_pa[0] = page_a + RAM_OFFSET;

    void'(gen.load_address(20, window));
    void'(gen.load_address(8, window + 64'h800));
    void'(gen.load_address(22, pte_va));
    foreach (targets[round]) begin
      // Old mapping through KNOWN, stack and PENDING bases
      void'(slow_copy(gen, 21, 20, 12));
      for (int i = 0; i < 6; i++) begin
        void'(gen.load(10 + i % 4, 20, 8 * ((5 * i + round) % 64)));
        void'(gen.load(11, 8, 8 * ((3 * i + round) % 64)));
        void'(gen.load(12, 21, 8 * ((7 * i + 1) % 64) + 512));
        void'(gen.store(13, 20 + (i % 2), 8 * i + 1024 + 64 * round));
        void'(gen.store(14, 8, 8 * i + 256 + 64 * round));
      end
      void'(gen.load(15, 20, 1024 + 64 * round));

      // New PTE through the data cache, then sfence.vma
      constant(gen, 23, wd_tb_ptw::pte_of(targets[round] + RAM_OFFSET, wd_tb_ptw::PTE_FLAGS),
                pte_va + 64'h100 + 64'(8 * round));
      void'(gen.store(23, 22, 0));
      void'(gen.sfence());
      gen.remap[window] = targets[round];

      // New mapping, stores included, then read back through the RAM alias
      void'(slow_copy(gen, 21, 20, 12));
      for (int i = 0; i < 6; i++) begin
        void'(gen.store(10 + i % 4, 20, 8 * i + 1536));
        void'(gen.load(12, 20, 8 * ((5 * i + 2) % 64)));
        void'(gen.load(13, 8, 8 * ((3 * i + 1) % 64)));
        void'(gen.load(14, 21, 8 * ((7 * i) % 64) + 512));
        void'(gen.store(11, 8, 8 * i + 128));
      end
      void'(gen.load_address(24, targets[round]));
      for (int i = 0; i < 6; i++) void'(gen.load(15, 24, 8 * i + 1536));
      void'(gen.load(15, 24, 1920));
    end
    run_gen(gen);
    expect_at_least("sfence.vma completed", core.flushes, 4);
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // R4: L2 errors on fills of early, back-end and commit-buffer requests
  // --------------------------------------------------------------------------

  task test_l2_error_fill();
    wd_tb_gen    gen = new("l2_error_fill");
    logic [63:0] value;
    logic [63:0] lost_va;
    logic [63:0] lost_pa;
    int          early_entries[$];
    watchdog = 400000;
    gen.setup();
    void'(gen.load_address(20, wd_tb_gen::HEAP + 64'h3000));

    // Back-end loads of fresh lines
    for (int i = 0; i < 4; i++) begin
      logic [63:0] va = wd_tb_gen::HEAP + 64'h3000 + 64'(128 * i);
      l2.error_count[line_of(va)] = 1;
      pause(gen);
      void'(slow_copy(gen, 21, 20, 10));
      void'(gen.load_fault(12, 21, 128 * i + 8, 5));
      void'(gen.load(13, 20, 128 * i + 16));
    end

    // Early stack loads of fresh lines
    void'(gen.load_address(8, wd_tb_gen::STACK_LOW));
    void'(gen.load(10, 8, 0));
    for (int i = 0; i < 4; i++) begin
      logic [63:0] va = wd_tb_gen::STACK_LOW + 64'h400 + 64'(128 * i);
      l2.error_count[line_of(va)] = 1;
      pause(gen);
      early_entries.push_back(gen.load_fault(12, 8, 64'h400 + 128 * i + 24, 5));
      void'(gen.load(13, 8, 64'h400 + 128 * i + 24));
    end

    // A committed store whose GetM fails is dropped
    lost_va = wd_tb_gen::HEAP + 64'h3800 + 64'h18;
    lost_pa = lost_va + RAM_OFFSET;
    l2.error_count[line_of(lost_va)] = 1;
    void'(gen.load_address(22, wd_tb_gen::HEAP + 64'h3800));
    pause(gen);
    void'(gen.store_lost(11, 22, 64'h18));
    pause(gen);
    void'(gen.load(14, 22, 64'h18));
    run_gen(gen);

    expect_at_least("load access faults checked", core.exceptions_checked, 8);
    expect_at_least("claimed loads that took the access fault", core.claimed_faults, 2);
    $display("measure: claimed loads with an access fault %0d, error responses %0d",
             core.claimed_faults, l2.errors_sent);
    if (!vif.lsu_core_buserr_irq) log.error("buserr", "bus-error interrupt not raised");
    read_register(8'h10, value);
    if (value[0] !== 1'b1) log.error("buserr", $sformatf("BUSERR_STATUS reads %h", value));
    read_register(8'h18, value);
    if (value[43:0] !== lost_pa[43:0])
      log.error("buserr", $sformatf("BUSERR_ADDR reads %h, store was at %h", value, lost_pa));
    write_register(8'h10, 64'h1);
    repeat (3) step();
    if (vif.lsu_core_buserr_irq) log.error("buserr", "interrupt still high after PENDING was cleared");
    read_register(8'h10, value);
    if (value[0] !== 1'b0) log.error("buserr", $sformatf("BUSERR_STATUS reads %h after clear", value));
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // R5: disambiguator overflow with a mispredict, claims checked afterwards
  // --------------------------------------------------------------------------

  task test_fed_overflow_recover();
    wd_tb_gen gen = new("fed_overflow_recover");
    int       branch;
    watchdog = 400000;
    gen.setup();
    void'(gen.addi(2, 2, -1024));
    for (int round = 0; round < 4; round++) begin
      pause(gen);
      void'(hold_commit(gen, 150));
      for (int i = 0; i < 40; i++) void'(gen.store(10 + i % 6, 2, 8 * i));
      branch = gen.branch();
      gen.trace.mispredict[branch] = 10 + 4 * round;
      for (int i = 0; i < 6; i++) void'(gen.load(10 + i % 6, 2, 512 + 8 * i));
    end
    pause(gen);
    for (int i = 0; i < 8; i++) void'(gen.load(10 + i % 6, 2, 512 + 8 * i));
    pause(gen);
    gen.trace.must_claim_from = gen.trace.insns.size();
    for (int i = 0; i < 40; i++) begin
      void'(gen.load(10 + i % 6, 2, 512 + 8 * (i % 16)));
      void'(gen.addi(16, 16, 1));
    end
    run_gen(gen);
    expect_at_least("recoveries", core.recoveries, 4);
    expect_at_least("loads checked for a claim after the overflow", core.must_claim_checked, 40);
    if (!fed) note_absent("FED");
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // R6: snoop bursts to M lines with PutM in flight and migrations
  // --------------------------------------------------------------------------

  task test_snoop_burst(bit judge_offer);
    wd_tb_gen gen = new("snoop_burst");
    watchdog = 1000000;
    gen.setup();
    for (int round = 0; round < 60; round++) begin
      // Dirty lines of one data-cache set, so victims leave as PutM
      void'(gen.load_address(20, wd_tb_gen::HEAP + 64'h4000 + 64'(64 * (round % 8))));
      for (int i = 0; i < 10; i++) begin
        void'(gen.store(10 + i % 6, 20, 0));
        move(gen, 20, 4096);
      end
      // Lines shared by stack and other bases migrate
      void'(gen.addi(21, 2, -64 * (round % 16)));
      void'(gen.store(11, 21, 0));
      void'(gen.load(12, 2, -64 * (round % 16)));
      void'(gen.store(13, 2, 8 - 64 * (round % 16)));
      void'(gen.load(14, 21, 8));
      gen.random_call(0);
    end
    start_block();
    busy_system(0);
    l2.snoop_pct = 5;
    l2.burst_pct = 30;
    l2.srsp_ready_pct = 80;
    l2.offer_judge = judge_offer;
    load_program(gen.trace);
    run_program(800000);
    measure("snoop_latency_max", $sformatf("%0d", l2.worst_snoop));
    measure("snoops_answered", $sformatf("%0d", l2.snoops_answered));
    l2.report_offer("snoop_burst");
    expect_at_least("snoop bursts", l2.bursts, 20);
    expect_at_least("snoops answered", l2.snoops_answered, 200);
    if (l2.worst_snoop > 8)
      log.error("target", $sformatf("snoop answered after %0d cycles, bound 8", l2.worst_snoop));
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // R10: same-cycle concurrency of back-end and early traffic
  // --------------------------------------------------------------------------

  task test_throughput();
    wd_tb_gen gen = new("throughput");
    int       bursts = 0;
    int       full_cycles = 0;
    int       burst_cycles = 0;
    int       ready_low = 0;
    int       decode_stalls = 0;
    int       early_results = 0;
    int       first_round;
    watchdog = 400000;
    gen.setup();
    void'(gen.load_address(20, wd_tb_gen::HEAP + 64'h1000));
    void'(gen.addi(2, 2, -512));
    // Warm the lines of both sides
    for (int i = 0; i < 64; i++) void'(gen.load(10, 20, 8 * i));
    for (int i = 0; i < 64; i++) void'(gen.load(10, 2, 8 * i));
    pause(gen);
    first_round = gen.trace.insns.size();
    for (int round = 0; round < 12; round++) begin
      int entry;
      pause(gen);
      // Backlog: loads in pairs on different banks and stores resolved early,
      // all waiting on one late register
      entry = slow_copy(gen, 21, 20, 12);
      gen.trace.group_length[entry] = 2;
      for (int i = 0; i < 12; i++) begin
        entry = gen.load(10 + i % 3, 21, 32 * ((i + round) % 8));
        gen.trace.group_length[entry] = i < 8 ? 3 : 2;
        void'(gen.load(13 + i % 3, 21, 32 * ((i + 3) % 8) + 16));
        if (i < 8) void'(gen.store(21, 20, 256 + 8 * i));
      end
      // Decode stream: groups of two claimable stack loads and two ALU uops
      for (int g = 0; g < 16; g++) begin
        entry = gen.load(16, 2, 8 * ((2 * g) % 64));
        gen.trace.group_length[entry] = 4;
        void'(gen.load(17, 2, 8 * ((2 * g + 1) % 64)));
        void'(gen.addi(18, 18, 1));
        void'(gen.addi(19, 19, 2));
      end
    end
    start_block();
    busy_system(0);
    core.issue_delay_pct = 0;
    core.bubble_pct = 0;
    core.commit_max = 4;
    l2.req_ready_pct = 100;
    load_program(gen.trace);
    core.last_commit_cycle = cycle;
    while (!core.finished() && cycle < 300000) begin
      int loads_issued = 0;
      bit store_issued;
      bit presented;
      step();
      // Bursts only: the warm-up misses are reissued by design
      if (core.next_index <= first_round) continue;
      foreach (vif.core_lsu_ld_issue[p])
        if (vif.core_lsu_ld_issue[p].valid) begin
          if (vif.lsu_core_ld_issue_ready[p]) loads_issued++;
          else ready_low++;
        end
      store_issued = vif.core_lsu_st_issue.valid && vif.lsu_core_st_issue_ready;
      presented = vif.core_lsu_dec_valid_d;
      if (loads_issued == 2 || store_issued) begin
        burst_cycles++;
        if (presented && !vif.lsu_core_dec_ready_d) decode_stalls++;
      end
      foreach (vif.lsu_core_result[p]) if (p < 2 && vif.lsu_core_result[p].valid) early_results++;
      if (loads_issued == 2 && store_issued && presented && vif.lsu_core_dec_ready_d &&
          vif.lsu_core_result[0].valid && vif.lsu_core_result[1].valid)
        full_cycles++;
      if (cycle - core.last_commit_cycle > stall_limit) begin
        log.error("watchdog", "no commit in the throughput run");
        break;
      end
    end
    repeat (50) step();
    measure("throughput_full_cycles", $sformatf("%0d", full_cycles));
    measure("throughput_burst_cycles", $sformatf("%0d", burst_cycles));
    measure("throughput_issue_ready_low", $sformatf("%0d", ready_low));
    measure("throughput_decode_stalls", $sformatf("%0d", decode_stalls));
    measure("throughput_early_results", $sformatf("%0d", early_results));
    if (track_all && stack_cache && fed) begin
      if (ready_low > 0) log.error("target", $sformatf("issue ready low in %0d burst cycles", ready_low));
      if (decode_stalls > 0) log.error("target", $sformatf("decode stalled in %0d burst cycles", decode_stalls));
      if (full_cycles == 0)
        log.error("target", "no cycle with 2 back-end loads, 1 store, 2 early results and a decode");
    end
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // R11 and S6: LR, migrations of the line, then SC
  // --------------------------------------------------------------------------

  task test_lrsc_migration();
    wd_tb_gen gen = new("lrsc_migration");
    int       successes = 0;
    watchdog = 400000;
    gen.setup();
    void'(gen.addi(2, 2, -2048));
    for (int round = 0; round < 16; round++) begin
      int offset = 64 * round;
      void'(gen.addi(20, 2, offset + 8 * (round % 4)));
      void'(gen.load(10, 2, offset + 32));
      void'(gen.lr(21, 20));
      // Own stack accesses pull the line to the stack cache and back
      void'(gen.load(11, 2, offset + 40));
      if (round % 2 == 0) void'(gen.store(12, 2, offset + 48));
      void'(gen.load(13, 20, 16));
      void'(gen.load(14, 2, offset + 56));
      void'(gen.alu("add", 22, 21, 11));
      void'(gen.sc(23, 20, 22));
      void'(gen.load(15, 20, 0));
      void'(gen.load(15, 2, offset + 8 * (round % 4)));
    end
    run_gen(gen);
    if (!stack_cache) note_absent("STACK_CACHE");
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // S2: an AMO sees a store still waiting in the commit buffer
  // --------------------------------------------------------------------------

  task test_amo_after_store();
    wd_tb_gen gen = new("amo_after_store");
    watchdog = 400000;
    gen.setup();
    void'(gen.addi(2, 2, -512));
    for (int round = 0; round < 24; round++) begin
      logic [63:0] target = round % 2 == 0 ? wd_tb_gen::HEAP + 64'(8 * round) :
                            gen.regs[2] + 64'(8 * round);
      void'(gen.load_address(20, target));
      if (round % 2 == 0) void'(gen.store(10 + round % 5, 20, 0));
      else void'(gen.store(10 + round % 5, 2, 8 * round));
      if (round % 3 == 1) void'(gen.store(12, 20, 8));
      void'(gen.amo_add(21, 20, 11));
      void'(gen.load(22, 20, 0));
      if (round % 2 == 1) void'(gen.load(23, 2, 8 * round));
    end
    run_gen(gen);
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // S3: ordered start; interrupts before the grant must not repeat effects
  // --------------------------------------------------------------------------

  task test_amo_start_grant();
    wd_tb_gen gen = new("amo_start_grant");
    watchdog = 400000;
    gen.setup();
    void'(gen.load_address(20, wd_tb_gen::HEAP + 64'h800));
    void'(gen.load_address(24, wd_tb_ptw::IO_VA + 64'h40));
    for (int round = 0; round < 30; round++) begin
      void'(gen.amo_add(21, 20, 11));
      void'(gen.load(22, 20, 0));
      void'(gen.store(21, 24, 8 * (round % 4)));
      void'(gen.load(23, 24, 8 * ((round + 3) % 4)));
      void'(gen.load(23, 24, 2 * (round % 4), 1, 0));
    end
    void'(gen.load(22, 20, 0));
    start_block();
    busy_system(0);
    core.interrupt_before_grant_pct = 40;
    core.grant_delay_max = 6;
    load_program(gen.trace);
    run_program(200000);
    expect_at_least("interrupts taken before a grant", core.interrupts, 5);
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // S5: a miss must not overtake the eviction of its line
  // --------------------------------------------------------------------------

  task test_evict_then_miss();
    wd_tb_gen gen = new("evict_then_miss");
    watchdog = 600000;
    gen.setup();
    for (int round = 0; round < 8; round++) begin
      // Twelve lines of one data-cache set, dirty on even rounds
      void'(gen.load_address(20, wd_tb_gen::HEAP + 64'h4000 + 64'(64 * round)));
      for (int i = 0; i < 12; i++) begin
        if (round % 2 == 0) void'(gen.store(10 + i % 6, 20, 8));
        else void'(gen.load(10 + i % 6, 20, 8));
        move(gen, 20, 4096);
      end
      void'(gen.load_address(20, wd_tb_gen::HEAP + 64'h4000 + 64'(64 * round)));
      for (int i = 0; i < 4; i++) begin
        void'(gen.load(10 + i, 20, 8));
        move(gen, 20, 4096);
      end
      // Six lines of one stack-cache set
      void'(gen.load_address(8, wd_tb_gen::STACK_LOW + 64'(64 * round)));
      for (int i = 0; i < 6; i++) begin
        if (round % 2 == 0) void'(gen.store(11, 8, 16));
        else void'(gen.load(11, 8, 16));
        move(gen, 8, 2048);
      end
      void'(gen.load_address(8, wd_tb_gen::STACK_LOW + 64'(64 * round)));
      void'(gen.load(12, 8, 16));
      move(gen, 8, 2048);
      void'(gen.load(13, 8, 16));
    end
    start_block();
    busy_system(0);
    l2.evict_ack_min = 30;
    l2.srsp_ready_pct = 40;
    load_program(gen.trace);
    run_program(400000);
    expect_at_least("evictions", l2.evictions, 40);
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // Forwarding from several stores, byte by byte
  // --------------------------------------------------------------------------

  task test_forward_bytes();
    wd_tb_gen gen = new("forward_bytes");
    watchdog = 400000;
    gen.setup();
    void'(gen.addi(2, 2, -1024));
    for (int r = 22; r < 28; r++) begin
      void'(gen.lui(r, $urandom()));
      void'(gen.alu("mul", r, r, r));
    end
    for (int round = 0; round < 60; round++) begin
      int base = round % 3 == 0 ? 2 : round % 3 == 1 ? 11 : 21;
      int window = 8 * ((round * 5) % 56);
      pause(gen);
      if (round % 2 == 0) void'(hold_commit(gen, 60));
      if (base == 21) void'(slow_copy(gen, 21, 11, 8));
      for (int i = 0; i < 4; i++) begin
        int size = $urandom_range(3);
        int offset = $urandom_range(16 - (1 << size));
        int data = 22 + $urandom_range(5);
        if (i == 2 && round % 4 == 1) begin
          void'(gen.alu("mul", 28, data, 5));
          gen.trace.insns[gen.trace.insns.size() - 1].wb_delay = 15;
          data = 28;
        end
        void'(gen.store(data, base, window + offset, size));
      end
      for (int i = 0; i < 6; i++) begin
        int size = $urandom_range(3);
        int offset = $urandom_range(16 - (1 << size));
        void'(gen.load(16 + i % 4, base, window + offset, size, $urandom_range(1)));
      end
    end
    run_gen(gen);
    expect_at_least("loads checked", core.loads_checked, 300);
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // Misaligned, line-crossing and page-crossing accesses
  // --------------------------------------------------------------------------

  task test_misaligned_cross();
    wd_tb_gen gen = new("misaligned_cross");
    watchdog = 400000;
    gen.setup();
    void'(gen.addi(2, 2, -1024));
    void'(gen.load_address(20, wd_tb_gen::HEAP + 64'h1000));
    for (int round = 0; round < 64; round++) begin
      int size = 1 + round % 3;
      int base = round % 4 == 0 ? 2 : round % 4 == 1 ? 20 : round % 4 == 2 ? 8 : 21;
      int offset;
      if (round % 8 == 7) begin
        // Across a page of the heap
        void'(gen.load_address(21, wd_tb_gen::HEAP + 64'h2000 - 64'(1 << size) + 1));
        base = 21;
        offset = 0;
      end else begin
        offset = 64 * (round % 8) + 64 - (1 << size) + 1 + round % 3;
        if (base == 21) void'(slow_copy(gen, 21, 20, 6));
      end
      if (base == 8) void'(gen.addi(8, 2, 0));
      void'(gen.store(10 + round % 6, base, offset, size));
      void'(gen.load(11, base, offset, size, round % 2));
      void'(gen.load(12, base, offset + 1, size - 1, 1));
      void'(gen.load(13, base, offset - 3, 3));
      if (round % 4 == 3) pause(gen);
      void'(gen.load(14, base, offset, size, 1));
      void'(gen.load(15, base, offset + (1 << size) - 2, 1));
    end
    run_gen(gen);
    expect_at_least("loads checked", core.loads_checked, 300);
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // Page and access faults of each kind, with tval
  // --------------------------------------------------------------------------

  task test_page_faults();
    wd_tb_gen gen = new("page_faults");
    watchdog = 400000;
    gen.setup();
    for (int round = 0; round < 2; round++) begin
      for (int page = 0; page < wd_tb_ptw::FAULT_PAGES; page++) begin
        int base = 20;
        int load_cause = wd_tb_ptw::fault_cause(page, 0);
        int store_cause = wd_tb_ptw::fault_cause(page, 1);
        longint offset = 8 * (1 + round) + 512 * round;
        pause(gen);
        void'(gen.load_address(20, wd_tb_ptw::FAULT_VA + 64'(4096 * page)));
        if (round == 1) begin
          void'(slow_copy(gen, 21, 20, 8));
          base = 21;
        end
        if (load_cause >= 0) void'(gen.load_fault(10, base, offset, load_cause));
        else void'(gen.load(10, base, offset));
        void'(gen.load(11, 2, -8));
        if (store_cause >= 0) void'(gen.store_fault(12, base, offset + 8, store_cause));
        else void'(gen.store(12, base, offset + 8));
        if (load_cause >= 0) void'(gen.load_fault(13, base, offset + 6, load_cause, 1));
        else void'(gen.load(13, base, offset + 8));
      end
    end
    run_gen(gen);
    expect_at_least("exceptions checked", core.exceptions_checked, 20);
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // Store-load order violation and its replay
  // --------------------------------------------------------------------------

  task test_store_load_replay();
    wd_tb_gen gen = new("store_load_replay");
    watchdog = 400000;
    gen.setup();
    void'(gen.load_address(20, wd_tb_gen::HEAP + 64'h1800));
    void'(gen.addi(2, 2, -256));
    for (int round = 0; round < 24; round++) begin
      int size = round % 4;
      int offset = 8 * (round % 16);
      pause(gen);
      void'(gen.load(10, 20, offset));
      void'(gen.load(10, 2, offset));
      void'(slow_copy(gen, 21, round % 2 == 0 ? 20 : 2, 20));
      void'(gen.store(11 + round % 4, 21, offset + (round % 3), size));
      void'(gen.load(14, round % 2 == 0 ? 20 : 2, offset, 3));
      void'(gen.load(15, round % 2 == 0 ? 20 : 2, offset + 4, 2));
    end
    run_gen(gen);
    expect_at_least("replays", core.replays, 12);
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // Snoop invalidation of a performed, uncommitted load
  // --------------------------------------------------------------------------

  task test_snoop_replay();
    wd_tb_gen gen = new("snoop_replay");
    watchdog = 400000;
    gen.setup();
    void'(gen.load_address(20, wd_tb_gen::HEAP + 64'h2400));
    for (int round = 0; round < 16; round++) begin
      logic [63:0] va = wd_tb_gen::HEAP + 64'h2400 + 64'(64 * round);
      int          entry;
      pause(gen);
      void'(gen.load(10, 20, 64 * round));
      pause(gen);
      entry = hold_commit(gen, 80);
      gen.trace.snoop_delay[entry] = 40;
      gen.trace.snoop_line[entry] = line_of(va);
      gen.trace.snoop_down[entry] = 0;
      void'(gen.load(11, 20, 64 * round + 8));
      void'(gen.load(12, 20, 64 * round + 16));
      void'(slow_copy(gen, 21, 20, 3));
      void'(gen.load(13, 21, 64 * round + 24));
    end
    run_gen(gen);
    $display("measure: loads marked by an invalidation %0d, replays %0d", core.lost_line_loads,
             core.replays);
    expect_at_least("loads performed before an invalidation", core.lost_line_loads, 16);
    expect_at_least("replays", core.replays, 16);
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // Early load over a misaligned, line-crossing older store
  // --------------------------------------------------------------------------

  task test_early_over_misaligned_store();
    wd_tb_gen gen = new("early_over_misaligned_store");
    watchdog = 400000;
    gen.setup();
    void'(gen.addi(2, 2, -1024));
    for (int i = 0; i < 64; i++) void'(gen.load(10, 2, 8 * i));
    for (int round = 0; round < 48; round++) begin
      int line = 64 * (round % 8);
      int start = line + 64 - 1 - round % 7;
      int data = 10 + round % 4;
      pause(gen);
      if (round % 3 == 0) begin
        void'(gen.alu("mul", 16, data, 5));
        gen.trace.insns[gen.trace.insns.size() - 1].wb_delay = 20;
        data = 16;
      end
      void'(gen.store(data, 2, start, 3));
      void'(gen.load(11, 2, line + 56, 3));
      void'(gen.load(12, 2, line + 64, 3));
      void'(gen.load(13, 2, line + 60, 2));
      void'(gen.load(14, 2, line + 64 + 4, 2));
      void'(gen.load(15, 2, line + 48, 3));
      void'(gen.load(15, 2, start, 0));
    end
    run_gen(gen);
    expect_at_least("loads checked", core.loads_checked, 250);
    if (!fed) note_absent("FED");
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // Data-cache hit latency of issued loads
  // --------------------------------------------------------------------------

  task test_dcache_hit_latency();
    wd_tb_gen gen = new("dcache_hit_latency");
    int       counted = 0;
    int       lowest = 1000;
    int       highest = 0;
    watchdog = 400000;
    gen.setup();
    void'(gen.load_address(20, wd_tb_gen::HEAP + 64'h1000));
    for (int i = 0; i < 32; i++) void'(gen.load(10, 20, 8 * i));
    pause(gen);
    gen.trace.latency_from = gen.trace.insns.size();
    for (int i = 0; i < 40; i++) begin
      void'(slow_copy(gen, 21, 20, 8));
      void'(gen.load(10 + i % 4, 21, 8 * ((7 * i) % 32)));
      void'(gen.addi(14, 14, 1));
      void'(gen.addi(15, 15, 1));
    end
    start_block();
    busy_system(0);
    core.issue_delay_pct = 0;
    load_program(gen.trace);
    run_program(100000);
    // A first access may miss the DTLB, so the figure is the most common latency
    begin
      int histogram[int];
      int common = -1;
      for (int i = core.hit_latency.size() - 40; i < core.hit_latency.size(); i++) begin
        if (i < 0) continue;
        counted++;
        histogram[core.hit_latency[i]]++;
        if (core.hit_latency[i] < lowest) lowest = core.hit_latency[i];
        if (core.hit_latency[i] > highest) highest = core.hit_latency[i];
      end
      foreach (histogram[latency]) $display("measure: latency %0d cycles: %0d loads", latency, histogram[latency]);
      foreach (histogram[latency])
        if (common < 0 || histogram[latency] > histogram[common]) common = latency;
      measure("dc_hit_latency", $sformatf("%0d", common));
      measure("dc_hit_latency_min", $sformatf("%0d", lowest));
      measure("dc_hit_latency_max", $sformatf("%0d", highest));
      if (counted < 40) log.error("test", $sformatf("only %0d issued loads measured", counted));
      if (common != 4 || lowest < 4)
        log.error("target", $sformatf("hit latency %0d cycles from issue (lowest %0d), expected 4",
                                      common, lowest));
      if (common >= 0 && histogram[common] < 36)
        log.error("target", $sformatf("only %0d of %0d warm loads took %0d cycles", histogram[common],
                                      counted, common));
    end
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // Invalidation between an early read and commit while the line migrates
  // --------------------------------------------------------------------------

  task test_snoop_migrating_early();
    wd_tb_gen gen = new("snoop_migrating_early");
    watchdog = 600000;
    gen.setup();
    void'(gen.addi(2, 2, -2048));
    for (int round = 0; round < 32; round++) begin
      int          offset = 64 * (round % 24);
      logic [63:0] va = gen.regs[2] + 64'(offset);
      int          entry;
      pause(gen);
      void'(gen.store(10, 2, offset + 8));
      void'(gen.load(10, 2, offset + 8));
      pause(gen);
      void'(hold_commit(gen, 60));
      void'(gen.load(11, 2, offset));
      // Another base pulls the line to the data cache
      void'(gen.addi(20, 2, offset));
      entry = gen.load(12, 20, 16);
      gen.trace.snoop_delay[entry] = round % 16;
      gen.trace.snoop_line[entry] = line_of(va);
      gen.trace.snoop_down[entry] = 0;
      void'(gen.load(13, 2, offset + 24));
    end
    run_gen(gen, 400000);
    $display("measure: loads marked by an invalidation %0d, replays %0d", core.lost_line_loads,
             core.replays);
    expect_at_least("loads performed before an invalidation", core.lost_line_loads, 16);
    if (!stack_cache) note_absent("STACK_CACHE");
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // A mispredicted branch that commits in its own recovery cycle, while
  // younger claimed loads whose tags wrap past zero wait in the EIQ
  // --------------------------------------------------------------------------

  task test_recovery_branch_commits();
    wd_tb_gen gen = new("recovery_branch_commits");
    longint   start;
    int       in_recovery = 0;
    int       near_wrap = 0;
    watchdog = 400000;
    gen.setup();
    void'(gen.load_address(20, wd_tb_gen::HEAP + 64'h3000));
    for (int i = 0; i < 4; i++) void'(gen.load(16, 20, 64 * i));
    for (int i = 0; i < 8; i++) void'(gen.load(16, 2, -8 * (i + 1)));

    // Nine tags a round, so the branch tag steps across the wrap
    for (int round = 0; round < 64; round++) begin
      wd_tb_gen wrong = new("wrong");
      int       branch;
      pause(gen);
      branch = gen.branch();
      gen.trace.insns[branch].wb_delay = 16;
      wrong.regs = gen.regs;
      wrong.pc = gen.pc;
      for (int i = 0; i < 28; i++) begin
        if (i % 3 == 2) void'(wrong.load(16 + i % 4, 2, -8 * (i % 8 + 1)));
        else void'(wrong.load(16 + i % 4, 20, 8 * (i % 32)));
      end
      gen.trace.wrong_path[branch] = wrong.trace.insns;
      gen.trace.mispredict[branch] = 0;
      for (int i = 0; i < 8; i++) void'(gen.load(21 + i % 4, 2, -8 * (8 - i)));
    end

    start_block();
    busy_system(0);
    load_program(gen.trace);
    core.commit_min = 1;
    start = cycle;
    core.last_commit_cycle = cycle;
    while (!core.finished()) begin
      step();
      // The branch is the oldest uop, so an empty ROB after the commits
      // means that it committed in its recovery cycle
      if (vif.core_lsu_recover.valid && !vif.core_lsu_commit.oldest_valid) begin
        in_recovery++;
        if (vif.core_lsu_recover.rob_tag > 8'd224) near_wrap++;
      end
      if (cycle - start > 200000 || cycle - core.last_commit_cycle > stall_limit) begin
        log.error("watchdog", $sformatf("trace not finished, oldest %s",
                                        core.rob.size() > 0 ? core.rob[0].describe() : "none"));
        break;
      end
    end
    repeat (50) step();
    $display("measure: recoveries %0d, branch committed in its recovery cycle %0d, %0d of them with a tag above 224",
             core.recoveries, in_recovery, near_wrap);
    expect_at_least("recoveries", core.recoveries, 64);
    expect_at_least("branches committed in their recovery cycle", in_recovery, 48);
    expect_at_least("of those, tags above 224", near_wrap, 4);
    finish_counters();
  endtask

endclass
