// ============================================================================
// wd_tb_mutants.svh  Tests added for surviving mutants
// ============================================================================

class wd_tb_mutants extends wd_tb_recovery;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "kill_sc_fill_snoops": test_kill_sc_fill_snoops();
      default:               super.dispatch(name);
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

endclass
