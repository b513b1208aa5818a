// ============================================================================
// wd_tb_kill.svh  Tests that kill table mutants
// ============================================================================

class wd_tb_kill extends wd_tb_closure;

  // Walk monitor
  bit          walk_watch;
  bit          walk_open;
  logic [35:0] walk_vpn;
  longint      walk_accepted;
  longint      last_sfence_done = -100;
  int          walks_across_flush;
  longint      rewalk_due[logic [35:0]];

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "kill_walk_across_sfence": test_kill_walk_across_sfence();
      "kill_sc_other_line":      test_kill_sc_other_line();
      default:                   super.dispatch(name);
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Page-walk port monitor
  // --------------------------------------------------------------------------

  // The flush of an sfence.vma is applied in the cycle before its done. A walk
  // accepted two or more cycles before done and answered at or after done
  // started before the flush, so it must not be installed, and the next use
  // of its page must walk again.
  virtual function void observe();
    super.observe();
    if (!walk_watch) return;
    if (vif.lsu_core_sfence_done) last_sfence_done = cycle;
    if (walk_open && vif.ptw_lsu_rsp.valid) begin
      if (walk_accepted < last_sfence_done - 1 && cycle >= last_sfence_done) begin
        walks_across_flush++;
        rewalk_due[walk_vpn] = cycle;
      end
      walk_open = 0;
    end
    if (vif.lsu_ptw_req.valid && vif.ptw_lsu_req_ready) begin
      rewalk_due.delete(vif.lsu_ptw_req.vpn);
      walk_open     = 1;
      walk_vpn      = vif.lsu_ptw_req.vpn;
      walk_accepted = cycle;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Walk in flight across an sfence.vma
  // --------------------------------------------------------------------------

  // Loads behind an sfence.vma miss the DTLB and start a long walk while a
  // slow uop keeps the sfence.vma from the head. The flush lands before the
  // walk answers. After done the core refetches the loads, which must miss
  // and walk their page again.
  task test_kill_walk_across_sfence();
    wd_tb_gen gen = new("kill_walk_across_sfence");
    watchdog = 400000;
    gen.setup();
    for (int round = 0; round < 16; round++) begin
      logic [63:0] page = wd_tb_gen::HEAP + 64'(4096 * (round % 4));
      void'(gen.load_address(20, page));
      void'(hold_commit(gen, 6 + 2 * (round % 5)));
      void'(gen.sfence());
      for (int i = 0; i < 4; i++) void'(gen.load(10 + i, 20, 8 * (i + 4 * round)));
      void'(gen.alu("add", 14, 10, 13));
    end
    for (int i = 0; i < 4; i++) begin
      void'(gen.load_address(21, wd_tb_gen::HEAP + 64'(4096 * i)));
      void'(gen.load(15, 21, 256));
    end
    ptw.min_latency = 30;
    ptw.max_latency = 40;
    walk_watch = 1;
    walks_across_flush = 0;
    rewalk_due.delete();
    run_gen(gen);
    walk_watch = 0;
    foreach (rewalk_due[vpn])
      log.error("dtlb", $sformatf("walk of vpn %h answered in cycle %0d overlapped an sfence.vma flush, and its page was used again without a new walk",
                                  vpn, rewalk_due[vpn]));
    measure("kill_walks_across_flush", $sformatf("%0d", walks_across_flush));
    expect_at_least("walks answered after an sfence.vma flush that they started before",
                    walks_across_flush, 8);
    expect_at_least("sfence.vma completed", core.flushes, 16);
    finish_counters();
  endtask

  // --------------------------------------------------------------------------
  // SC outside the reserved line
  // --------------------------------------------------------------------------

  // LR of one line, then an SC of the next line, which must fail and leave
  // memory alone; every third round SCs the reserved line as a control
  task test_kill_sc_other_line();
    wd_tb_gen gen = new("kill_sc_other_line");
    watchdog = 400000;
    gen.setup();
    for (int round = 0; round < 18; round++) begin
      logic [63:0] line_a = wd_tb_gen::HEAP + 64'h1000 + 64'(128 * round);
      logic [63:0] line_b = line_a + 64 + 64'(8 * (round % 8));
      bit          control = round % 3 == 2;
      void'(gen.load_address(20, line_a));
      void'(gen.load_address(21, line_b));
      void'(gen.load(10, 21, 0));
      void'(gen.lr(22, 20));
      void'(gen.alu("add", 23, 22, 10));
      void'(gen.sc(24, control ? 20 : 21, 23));
      void'(gen.load(11, 21, 0));
      void'(gen.load(12, 20, 0));
      void'(gen.alu("add", 25, 24, 11));
    end
    run_gen(gen);
    finish_counters();
  endtask

endclass
