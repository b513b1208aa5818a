// ============================================================================
// wd_tb_tests.svh  Top-level tests
// ============================================================================

typedef class wd_tb_review2;
typedef class wd_tb_ordering;
typedef class wd_tb_review3;

class wd_tb_tests extends wd_tb_env;

  string trace_dir = "dv/tests/cases/traces";
  string programs[9] = '{"wd_recurse_O2", "wd_structs_O2", "wd_spills_O2", "wd_frames_O2",
                         "wd_globals_O2", "wd_arrays_O2", "wd_frames_O0", "wd_streams_O2",
                         "wd_deep_O2"};

  // L2-port view of a run
  int          port_gets;
  int          port_getm;
  int          port_putm;
  int          port_clean;
  int          port_open_hits;
  int          port_migrations;
  bit          port_open[logic [37:0]];
  logic [37:0] port_id_line[int];
  bit          port_side[logic [37:0]];
  bit          port_watch;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
    void'($value$plusargs("TRACE_DIR=%s", trace_dir));
  endfunction

  // Runs one test under the cycle watchdog and prints its verdict
  task run(string name);
    fork
      begin
        dispatch(name);
      end
      begin
        do @(posedge vif.clk_i); while (cycle < watchdog);
        log.error("watchdog", $sformatf("test still running after %0d cycles", watchdog));
      end
    join_any
    disable fork;
    if (core != null) begin
      $display("measure: %0d loads checked at commit, %0d exceptions checked, %0d traps",
               core.loads_checked, core.exceptions_checked, core.traps);
    end
    verdict(name);
  endtask

  // Each test class handles its own names and passes the rest up
  virtual task dispatch(string name);
    case (name)
      "programs":           test_programs(1);
      "programs_measure":   test_programs(0);
      "random_stream":      test_random(name, 1);
      "random_quiet":       test_random(name, 0);
      "random_squash":      test_random(name, 1, 50);
      "csrrw_sp_trap":      test_csrrw_sp_trap();
      "recover_sp_unknown": test_recover_sp_unknown();
      "four_sp_updates":    test_four_sp_updates();
      "reset_traffic":      test_reset_traffic();
      "early_stack_d6":     test_early_stack_d6();
      "snoop_stress":       test_snoop_stress(0);
      "snoop_stress_offer": test_snoop_stress(1);
      "review_squash_l2_error",
      "review_squash_snoop",
      "review_squash_wait_data",
      "review_squash_pregrant": run_review2(name);
      "spec_fault_reservation",
      "spec_amo_acquire",
      "spec_tlbsys_rd":         run_ordering(name);
      "review_nc_after_store",
      "review_replay_stands",
      "review_atomic_claim",
      "review_flush_fed",
      "review_fence_claim",
      "review_wide_ppn",
      "review_reset_one_edge":  run_review3(name);
      default: log.error("test", $sformatf("no test named %s", name));
    endcase
  endtask

  // Review tests of their own class, which drives this object
  task run_review2(string name);
    wd_tb_review2 review = new(this);
    review.run(name);
  endtask

  task run_ordering(string name);
    wd_tb_ordering ordering = new(this);
    ordering.run(name);
  endtask

  task run_review3(string name);
    wd_tb_review3 review = new(this);
    review.run(name);
  endtask

  function void busy_system(bit busy);
    core.mispredict_pct = busy ? 10 : 0;
    core.flush_per_10k  = busy ? 6 : 0;
    l2.snoop_pct        = busy ? 3 : 0;
  endfunction

  // --------------------------------------------------------------------------
  // L2-port monitor
  // --------------------------------------------------------------------------

  function void clear_port_counts();
    port_gets = 0;
    port_getm = 0;
    port_putm = 0;
    port_clean = 0;
    port_open_hits = 0;
    port_migrations = 0;
    port_open.delete();
    port_id_line.delete();
    port_side.delete();
  endfunction

  // Merges and migrations are not seen at the ports, so they are inferred.
  // An access to a line with a GetS or GetM still open at the L2 port counts
  // as a secondary miss. An access steered to the other cache than the last
  // access of a line the L1 still holds counts as a migration.
  function void port_access(wd_tb_uop uop, bit is_load);
    logic [63:0] paddr;
    logic [37:0] line;
    bit          side;
    if (uop == null || uop.wrong_path) return;
    if (!wd_tb_ptw::translate(uop.insn.address, paddr) || !wd_tb_ptw::cacheable(paddr)) return;
    line = paddr[43:6];
    side = stack_cache && uop.dec.rs1 inside {5'd2, 5'd8};
    if (is_load && port_open.exists(line)) port_open_hits++;
    if (!l2.holds.exists(line) && !port_open.exists(line)) port_side.delete(line);
    if (port_side.exists(line) && port_side[line] != side) port_migrations++;
    port_side[line] = side;
  endfunction

  virtual function void observe();
    wd_tb_uop offer[3];
    if (!port_watch) return;
    foreach (core.load_port[p]) offer[p] = core.load_port[p];
    offer[2] = core.store_port;

    // Requests, grants and evictions
    if (vif.lsu_l2_req.valid && vif.l2_lsu_req_ready) begin
      if (vif.lsu_l2_req.op == L2_GETS) port_gets++;
      if (vif.lsu_l2_req.op == L2_GETM) port_getm++;
      if (vif.lsu_l2_req.op inside {L2_GETS, L2_GETM}) begin
        port_open[vif.lsu_l2_req.addr[43:6]] = 1;
        port_id_line[int'(vif.lsu_l2_req.id)] = vif.lsu_l2_req.addr[43:6];
      end
    end
    if (vif.l2_lsu_rsp.valid && vif.lsu_l2_rsp_ready && vif.l2_lsu_rsp.last &&
        vif.l2_lsu_rsp.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M} &&
        port_id_line.exists(int'(vif.l2_lsu_rsp.id))) begin
      port_open.delete(port_id_line[int'(vif.l2_lsu_rsp.id)]);
      port_id_line.delete(int'(vif.l2_lsu_rsp.id));
    end
    if (vif.lsu_l2_srsp.valid && vif.l2_lsu_srsp_ready && !vif.lsu_l2_srsp.beat) begin
      if (vif.lsu_l2_srsp.op == SRSP_PUTM) port_putm++;
      if (vif.lsu_l2_srsp.op == SRSP_EVICT) port_clean++;
      if (vif.lsu_l2_srsp.op inside {SRSP_PUTM, SRSP_EVICT}) port_side.delete(vif.lsu_l2_srsp.line);
    end

    // Accesses: issued loads and stores, claimed loads
    for (int p = 0; p < 2; p++)
      if (vif.core_lsu_ld_issue[p].valid && vif.lsu_core_ld_issue_ready[p]) port_access(offer[p], 1);
    if (vif.core_lsu_st_issue.valid && vif.lsu_core_st_issue_ready) port_access(offer[2], 0);
    foreach (vif.lsu_core_claim_d4[i])
      if (vif.lsu_core_claim_d4[i].valid && vif.lsu_core_claim_d4[i].claimed) begin
        bit       late;
        wd_tb_uop uop = core.find_in_group(cycle - 4, int'(vif.lsu_core_claim_d4[i].rob_tag), late);
        if (!late) port_access(uop, 1);
      end
  endfunction

  function void report_port(string name, bit measured);
    string names[6] = '{"gets", "getm", "putm", "clean_evictions", "secondary_misses", "migrations"};
    int    values[6] = '{port_gets, port_getm, port_putm, port_clean, port_open_hits, port_migrations};
    $display("measure: L2 port: GetS %0d, GetM %0d, PutM %0d, clean evictions %0d, accesses to an open miss %0d, migrations implied by steering %0d",
             port_gets, port_getm, port_putm, port_clean, port_open_hits, port_migrations);
    if (measured)
      foreach (names[i]) $display("MEASURE %s_%s %0d", name, names[i], values[i]);
  endfunction

  // --------------------------------------------------------------------------
  // Program traces
  // --------------------------------------------------------------------------

  task test_programs(bit busy);
    longint totals[string];
    string  keys[6] = '{"LD_ALL", "LD_ALL_EARLY", "LD_SP", "LD_SP_EARLY", "CLAIM", "LD_ALL_UNKNOWN"};
    watchdog = 2000000;
    foreach (keys[k]) totals[keys[k]] = 0;
    start_block();
    port_watch = 1;
    foreach (programs[p]) begin
      wd_tb_trace trace = new(programs[p]);
      int errors = log.errors;
      if (!trace.load($sformatf("%s/%s.trace", trace_dir, programs[p]))) begin
        log.error("test", $sformatf("trace %s missing or malformed", programs[p]));
        return;
      end
      if (p > 0) reset_block(3);
      core = new(vif, log, track_all, fed);
      busy_system(busy);
      load_program(trace);
      clear_port_counts();
      run_program(400000);
      read_counters();
      $display("measure: --- %s (%0d instructions) ---", programs[p], trace.insns.size());
      report_counters();
      report_port(programs[p], !busy && programs[p] inside {"wd_streams_O2", "wd_deep_O2"});
      check_cache_program(programs[p]);
      foreach (keys[k]) totals[keys[k]] += longint'(counters[keys[k]]);
      if (log.errors != errors) $display("trace %s: %0d errors", programs[p], log.errors - errors);
    end
    $display("measure: all programs: sp-based loads %0d, resolved early %0d (%0.1f%%, target 90%%)",
             totals["LD_SP"], totals["LD_SP_EARLY"], percent(totals["LD_SP_EARLY"], totals["LD_SP"]));
    $display("measure: all programs: loads %0d, resolved early %0d (%0.1f%%, target 55%%), claimed %0d",
             totals["LD_ALL"], totals["LD_ALL_EARLY"], percent(totals["LD_ALL_EARLY"], totals["LD_ALL"]),
             totals["CLAIM"]);
    if (!busy) begin
      $display("MEASURE sp_loads_resolved_pct %0.1f", percent(totals["LD_SP_EARLY"], totals["LD_SP"]));
      $display("MEASURE all_loads_resolved_pct %0.1f", percent(totals["LD_ALL_EARLY"], totals["LD_ALL"]));
      $display("MEASURE loads_claimed_pct %0.1f", percent(totals["CLAIM"], totals["LD_ALL_EARLY"]));
    end
    port_watch = 0;
    if (!busy && track_all && stack_cache && fed) begin
      if (percent(totals["LD_SP_EARLY"], totals["LD_SP"]) < 90.0)
        log.error("target", "sp-based loads resolved early below 90%");
      if (percent(totals["LD_ALL_EARLY"], totals["LD_ALL"]) < 55.0)
        log.error("target", "loads resolved early below 55%");
    end
  endtask

  // The two large programs exist to leave the caches, so a run in which
  // nothing was evicted has lost its point
  function void check_cache_program(string name);
    if (name == "wd_streams_O2") begin
      if (port_putm < 64)
        log.error("program", $sformatf("%s: %0d PutM, expected at least 64", name, port_putm));
      if (port_gets + port_getm < 800)
        log.error("program", $sformatf("%s: %0d misses, expected at least 800", name,
                                       port_gets + port_getm));
    end
    if (name == "wd_deep_O2") begin
      if (port_putm + port_clean < 64)
        log.error("program", $sformatf("%s: %0d evictions, expected at least 64", name,
                                       port_putm + port_clean));
      if (stack_cache && port_migrations == 0)
        log.error("program", $sformatf("%s: no migration implied", name));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Random programs
  // --------------------------------------------------------------------------

  // With squash_pct, a uop squashed while it waits on an issue port stays
  // offered in its squash cycle in that share of cases
  task test_random(string name, bit busy, int squash_pct = 0);
    wd_tb_gen gen = new(name);
    watchdog = 1000000;
    gen.amo_pct = busy ? 2 : 0;
    gen.sfence_pct = busy ? 1 : 0;
    gen.random_program(busy ? 120 : 80);
    start_block();
    busy_system(busy);
    // Commit in the result cycle is drawn from the seed, and the test's own
    // random sequence is restored so that a seed gives the same program
    begin
      string state = process::self().get_randstate();
      core.commit_on_result = $urandom_range(1);
      process::self().set_randstate(state);
    end
    core.squash_issue_pct = squash_pct;
    load_program(gen.trace);
    run_program(600000);
    $display("measure: commit in the result cycle %0d, %0d loads committed so", core.commit_on_result,
             core.result_commit_loads);
    if (squash_pct > 0) begin
      $display("measure: %0d squashed uops taken on an issue port in their squash cycle",
               core.squashed_issues);
      if (core.squashed_issues == 0)
        log.error("test", "no squashed uop was taken on an issue port in its squash cycle");
    end
    if (name == "random_stream") l2.report_offer(name);
    read_counters();
    report_counters();
  endtask

  // Snoops in most cycles while sp and s0 traffic migrates lines
  task test_snoop_stress(bit judge_offer);
    wd_tb_gen gen = new("snoop_stress");
    watchdog = 1000000;
    gen.random_program(80);
    start_block();
    busy_system(1);
    l2.snoop_pct = 40;
    l2.snoop_free_pct = 10;
    l2.srsp_ready_pct = 70;
    l2.offer_judge = judge_offer;
    load_program(gen.trace);
    run_program(600000);
    $display("MEASURE snoop_stress_latency_max %0d", l2.worst_snoop);
    l2.report_offer("snoop_stress");
    if (l2.snoops_answered < 500)
      log.error("test", $sformatf("only %0d snoops answered", l2.snoops_answered));
    read_counters();
    report_counters();
  endtask

  // --------------------------------------------------------------------------
  // Directed cases
  // --------------------------------------------------------------------------

  // csrrw sp, addi sp and an sp-based load in one group; the csrrw writes back
  // in the cycle it commits and a full flush follows in that same cycle.
  task test_csrrw_sp_trap();
    wd_tb_gen gen = new("csrrw_sp_trap");
    watchdog = 200000;
    gen.setup();
    for (int i = 0; i < 8; i++) void'(gen.store(10 + i % 6, 2, -8 * (i + 1)));
    for (int delay = 7; delay <= 12; delay++) begin
      int entry;
      void'(gen.addi(2, 2, -128));
      for (int i = 0; i < 4; i++) void'(gen.store(11, 2, 8 * i));
      entry = gen.csrrw_scratch(2, 2);
      gen.trace.insns[entry].wb_delay = delay;
      gen.trace.group_length[entry] = 4;
      gen.trace.pause_before[entry] = 1;
      gen.trace.flush_at_commit[entry] = 1;
      void'(gen.addi(2, 2, -64));
      void'(gen.load(12, 2, 8));
      void'(gen.alu("or", 13, 2, 0));
      void'(gen.store(12, 2, 16));
      void'(gen.load(14, 2, 16));
      void'(gen.load(15, 2, 8, 2, 0));
      void'(gen.addi(2, 2, 64));
      void'(gen.csrrw_scratch(2, 2));
      void'(gen.load(10, 2, 0));
      void'(gen.addi(2, 2, 128));
    end
    start_block();
    busy_system(0);
    load_program(gen.trace);
    run_program(100000);
    if (core.flush_with_wb < 6)
      log.error("test", $sformatf("only %0d of 6 flushes met the csrrw writeback", core.flush_with_wb));
    read_counters();
    report_counters();
  endtask

  // A checkpoint holds sp PENDING on a producer that is later squashed, and
  // recovery meets that producer's writeback before, between and after.
  task test_recover_sp_unknown();
    wd_tb_gen gen = new("recover_sp_unknown");
    watchdog = 400000;
    gen.setup();

    // Warm the stack and globals lines and their pages, so that round 0 does
    // not hang on walk and L2 latency, for which no bound is given
    void'(gen.load(10, 2, -8));
    void'(gen.load(10, 2, -64));
    void'(gen.load(10, 3, 16));
    gen.trace.pause_before[gen.trace.insns.size()] = 1;
    void'(gen.store(2, 3, 16));
    for (int round = 0; round < 12; round++) begin
      int          outer;
      wd_tb_insn_t path[$];
      wd_tb_gen    wrong = new("wrong");

      // Case a: sp loaded, then a mispredicted branch while sp is PENDING
      void'(gen.load(2, 3, 16));
      outer = gen.branch();
      gen.trace.mispredict[outer] = 6;
      void'(gen.load(10, 2, -8));
      void'(gen.addi(2, 2, -32));
      void'(gen.load(11, 2, 24));
      void'(gen.addi(2, 2, 32));

      // Case b: the producer and the inner checkpoint sit on the wrong path
      outer = gen.branch();
      // Round 0 keeps a longer delay as margin over the first stack misses
      gen.trace.insns[outer].wb_delay = (round == 0 ? 80 : 40) + 4 * round;
      wrong.regs = gen.regs;
      wrong.pc = gen.pc;
      void'(wrong.alu("mul", 2, 10, 11));
      wrong.trace.insns[0].wb_delay = 6 + 6 * round;
      void'(wrong.addi(2, 2, -32));
      void'(wrong.branch());
      void'(wrong.addi(2, 2, 16));
      void'(wrong.alu("or", 12, 2, 0));
      gen.trace.wrong_path[outer] = wrong.trace.insns;
      gen.trace.inner_mispredict[outer] = 2;
      gen.trace.mispredict[outer] = 4;
      void'(gen.load(12, 2, -16));
      void'(gen.alu("or", 13, 2, 0));
      void'(gen.addi(2, 2, -48));
      void'(gen.store(13, 2, 8));
      void'(gen.load(14, 2, 8));
      void'(gen.addi(2, 2, 48));
      for (int i = 0; i < 6; i++) void'(gen.alu("mul", 10 + i % 4, 11, 12));
    end
    start_block();
    busy_system(0);
    load_program(gen.trace);
    run_program(200000);
    if (core.recoveries < 36)
      log.error("test", $sformatf("only %0d of 36 recoveries happened", core.recoveries));
    read_counters();
    report_counters();
  endtask

  // Four dependent sp updates in one group, with sp KNOWN and with sp PENDING
  task test_four_sp_updates();
    wd_tb_gen gen = new("four_sp_updates");
    watchdog = 200000;
    gen.setup();
    void'(gen.store(2, 3, 16));
    for (int round = 0; round < 40; round++) begin
      int entry;
      if (round % 2 == 1) void'(gen.load(2, 3, 16));
      entry = gen.addi(2, 2, -16);
      gen.trace.group_length[entry] = 4;
      void'(gen.addi(2, 2, -32 - 16 * (round % 4)));
      void'(gen.addi(2, 2, 8));
      void'(gen.addi(2, 2, -8 * (round % 3)));
      entry = gen.load(10, 2, 0);
      gen.trace.group_length[entry] = 4;
      void'(gen.addi(2, 2, -16));
      void'(gen.load(11, 2, 24));
      void'(gen.alu("or", 12, 2, 0));
      entry = gen.addi(2, 2, 16);
      gen.trace.group_length[entry] = 4;
      void'(gen.addi(2, 2, 40 + 16 * (round % 4)));
      void'(gen.addi(2, 2, -8));
      void'(gen.addi(2, 2, 16 + 8 * (round % 3)));
      void'(gen.load(13, 2, -8));
    end
    start_block();
    busy_system(0);
    load_program(gen.trace);
    run_program(100000);
    read_counters();
    report_counters();
  endtask

  // Reset under traffic, then a decode group, a snoop and a register read in
  // the first cycle after reset
  task test_reset_traffic();
    wd_tb_gen gen = new("reset_traffic");
    logic [63:0] value;
    watchdog = 1000000;
    gen.random_program(60);
    start_block();
    busy_system(1);
    load_program(gen.trace);
    for (int round = 0; round < 3; round++) begin
      repeat (800 + 400 * round) step();
      reset_block(2 + round);
      core = new(vif, log, track_all, fed);
      busy_system(1);
      core.bubble_pct = 0;
      load_program(gen.trace);
      l2.snoop_pct = 100;
      core.reg_request = '{valid: 1, write: 0, addr: 8'h08, wdata: '0};
      core.reg_read_pending = 1;
      core.reg_read_done = 0;
      step();
      l2.snoop_pct = 3;
      core.bubble_pct = 5;
      step();
      if (!core.reg_read_done || core.reg_read_data[2:0] != {fed, stack_cache, track_all})
        log.error("regs", "CONFIG read in the first cycle after reset not answered correctly");
    end
    run_program(600000);
    read_register(8'h08, value);
    if (value[2:0] != {fed, stack_cache, track_all})
      log.error("regs", $sformatf("CONFIG reads %h", value));
    read_counters();
    report_counters();
  endtask

  // Lines warmed by stores; afterwards every claimed sp-based load returns by D+6
  task test_early_stack_d6();
    wd_tb_gen gen = new("early_stack_d6");
    int       entry;
    watchdog = 200000;
    gen.setup();
    void'(gen.addi(2, 2, -256));
    for (int i = 0; i < 32; i++) void'(gen.store(10 + i % 6, 2, 8 * i));
    for (int i = 0; i < 32; i++) void'(gen.load(10 + i % 6, 2, 8 * i));
    gen.trace.d6_from = gen.trace.insns.size();
    gen.trace.pause_before[gen.trace.d6_from] = 1;
    for (int i = 0; i < 300; i++) begin
      entry = gen.load(10 + i % 4, 2, 8 * ((7 * i) % 32));
      gen.trace.group_length[entry] = 4;
      void'(gen.load(11 + i % 4, 2, 8 * ((11 * i + 3) % 32), i % 4));
      void'(gen.addi(14, 14, 1));
      void'(gen.alu("mul", 15, 15, 13));
    end
    start_block();
    busy_system(0);
    core.check_d6_hits = stack_cache;
    core.issue_delay_pct = 0;
    load_program(gen.trace);
    run_program(100000);
    if (!stack_cache) $display("measure: no stack cache in this build, claimed loads checked for data only");
    $display("measure: early stack loads checked for D+6: %0d", core.d6_checked);
    if (stack_cache && core.d6_checked < 300)
      log.error("test", $sformatf("only %0d of 600 stack loads were claimed", core.d6_checked));
    read_counters();
    report_counters();
  endtask

endclass
