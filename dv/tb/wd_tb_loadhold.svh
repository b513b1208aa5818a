// ============================================================================
// wd_tb_loadhold.svh  Load progress against a line taken after every grant
// ============================================================================

class wd_tb_loadhold extends wd_tb_evict;

  localparam logic [63:0] LOAD_AREA = wd_tb_ptw::RAM_VA + 64'h000a_4000;

  // Stream shape
  localparam int LOAD_ROUNDS = 48;
  localparam int AREA_LINES  = 8;
  localparam int STACK_LINES = 4;

  // A load is first waiter of an MSHR within one L2 round trip of its miss
  // and then completes on that install: at most 24 cycles of L2 latency, two
  // beats, a fill of at most 7 cycles and the hold of LOAD_HOLD (16) cycles,
  // taken as 64 cycles. The 16 MSHRs are shared by the stream, so a load can
  // wait for 16 such rounds ahead of its own.
  localparam int LOAD_BOUND = 16 * 64;

  // A snoop of a line held for a load waits for at most LOAD_HOLD + 1
  // cycles (Interface Specification, section 7.1). The margin covers the
  // other conditions of snoop ready, mostly fills in flight, which in this
  // test follow one another.
  localparam int SNOOP_WAIT_BOUND = 144;

  logic [37:0] taken_lines[$];
  bit          taken_drive;
  bit          taken_watch;
  bit          load_entry[int];
  bit          load_completed[int];
  bit          load_seen[int];
  wd_tb_uop    load_watch[$];
  int          worst_load = -1;
  int          loads_checked;
  int          taken_snoops;
  int          taken_accepted;
  longint      taken_offered_at[logic [37:0]];
  int          worst_taken_wait = -1;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "load_progress": test_load_progress();
      default:         super.dispatch(name);
    endcase
  endtask

  // ==========================================================================
  // Second agent and monitors
  // ==========================================================================

  virtual function void adjust_core_drive(longint cycle);
    super.adjust_core_drive(cycle);
    if (taken_drive) drive_taker();
  endfunction

  virtual function void observe();
    super.observe();
    if (taken_watch) observe_loads();
  endfunction

  // An invalidation of each line waits behind every grant of it, so the L2
  // model offers it in the first cycle after the grant acknowledgement. It
  // writes nothing, so the loaded values stay those of the trace.
  function void drive_taker();
    foreach (taken_lines[i]) begin
      logic [37:0] line = taken_lines[i];
      if (l2.snoop_pending(line)) continue;
      if (l2.state_of(line) == MESI_I && !l2.grant_open.exists(line) && !l2.pending_grant(line))
        continue;
      l2.inject_snoop(line, SNP_INV, 0);
      taken_snoops++;
    end
  endfunction

  function bit taken(logic [37:0] line);
    foreach (taken_lines[i]) if (taken_lines[i] == line) return 1;
    return 0;
  endfunction

  function void observe_loads();
    wd_l2_snp_t snp = vif.l2_lsu_snp;

    // Wait of each offered snoop of a taken line
    if (snp.valid && taken(snp.line)) begin
      if (!taken_offered_at.exists(snp.line)) taken_offered_at[snp.line] = cycle;
      if (vif.lsu_l2_snp_ready) begin
        int wait_cycles = int'(cycle - taken_offered_at[snp.line]);
        if (wait_cycles > worst_taken_wait) worst_taken_wait = wait_cycles;
        if (wait_cycles > SNOOP_WAIT_BOUND)
          log.error("load_progress", $sformatf("snoop of line %h accepted after %0d cycles, bound %0d",
                                               snp.line, wait_cycles, SNOOP_WAIT_BOUND));
        taken_accepted++;
        taken_offered_at.delete(snp.line);
      end
    end

    // Every load of the stream is watched from its decode, also after it
    // leaves the ROB, until its result or its squash
    foreach (core.rob[i]) begin
      wd_tb_uop uop = core.rob[i];
      if (uop.wrong_path || !load_entry.exists(uop.index) || uop.d_cycle < 0) continue;
      if (load_seen.exists(uop.seq)) continue;
      load_seen[uop.seq] = 1;
      load_watch.push_back(uop);
    end

    // Decode to result
    for (int i = load_watch.size() - 1; i >= 0; i--) begin
      wd_tb_uop uop = load_watch[i];
      int       latency = int'(cycle - uop.d_cycle);
      if (uop.result_seen) begin
        latency = int'(uop.result_cycle - uop.d_cycle);
        load_completed[uop.index] = 1;
        loads_checked++;
        if (latency > worst_load) worst_load = latency;
        if (latency > LOAD_BOUND)
          log.error("load_progress", $sformatf("load %0d took %0d cycles from decode to its result, bound %0d",
                                               uop.index, latency, LOAD_BOUND));
        load_watch.delete(i);
      end else if (uop.squashed || uop.wrong_path) begin
        load_watch.delete(i);
      end else if (latency > LOAD_BOUND) begin
        log.error("load_progress", $sformatf("load %0d without a result %0d cycles after its decode: %s",
                                             uop.index, LOAD_BOUND, uop.describe()));
        load_watch.delete(i);
      end
    end
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  function void add_taken(logic [63:0] vaddr);
    logic [63:0] paddr;
    void'(wd_tb_ptw::translate(vaddr, paddr));
    if (!taken(paddr[43:6])) taken_lines.push_back(paddr[43:6]);
  endfunction

  // A stream of loads on both pipes, on lines of the data cache and of the
  // stack (the stack cache where it is built), while the second agent takes
  // every line the core loads in the first cycle after each grant
  // acknowledgement. Each load must return its trace value within
  // LOAD_BOUND cycles of its decode, and commits must never stall for the
  // watchdog's limit.
  task test_load_progress();
    wd_tb_gen    gen = new("load_progress");
    logic [63:0] stack_base;
    int          entry;
    watchdog = 400000;
    gen.setup();
    seed_page(gen, LOAD_AREA);
    void'(gen.load_address(20, LOAD_AREA));
    void'(gen.addi(2, 2, -512));
    stack_base = gen.regs[2];
    for (int line = 0; line < AREA_LINES; line++) add_taken(LOAD_AREA + 64'(64 * line));
    for (int line = 0; line < STACK_LINES; line++) add_taken(stack_base + 64'(64 * line));
    pause(gen);

    for (int round = 0; round < LOAD_ROUNDS; round++) begin
      int area = round % AREA_LINES;
      int word = 8 * (round % 8);

      // No store is in flight, so the sp load is claimed early
      if (round % 4 == 0) pause(gen);
      entry = gen.load(18, 2, 64 * (round % STACK_LINES) + word);
      load_entry[entry] = 1;
      entry = gen.load(16, 20, 64 * area + word);
      load_entry[entry] = 1;
      entry = gen.load(17, 20, 64 * ((area + 3) % AREA_LINES) + (word ^ 8));
      load_entry[entry] = 1;
      void'(gen.alu("add", 21, 16, 17));
    end
    pause(gen);

    start_block();
    busy_system(0);
    load_program(gen.trace);
    core.issue_delay_pct = 0;
    l2.write_pct = 0;
    ptw.ready_percent = 100;
    taken_watch = 1;
    taken_drive = 1;
    run_program(200000);
    taken_drive = 0;
    taken_watch = 0;

    $display("measure: %0d loads checked, worst decode to result %0d cycles, %0d invalidations offered, %0d accepted, worst snoop wait %0d cycles, %0d claims",
             loads_checked, worst_load, taken_snoops, taken_accepted, worst_taken_wait, core.claims);
    measure("load_progress", $sformatf("%0d of %0d loads completed, worst decode to result %0d cycles, worst snoop wait %0d cycles, %0d invalidations accepted",
                                       load_completed.size(), load_entry.size(), worst_load,
                                       worst_taken_wait, taken_accepted));
    l2.report_offer("load_progress");
    expect_at_least("loads completed", load_completed.size(), load_entry.size());
    // Every round's line is taken from this L1 at least once
    expect_at_least("second-agent invalidations accepted", taken_accepted, LOAD_ROUNDS);
    expect_at_least("claimed early loads", core.claims, 1);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    finish_counters();
  endtask

endclass
