// ============================================================================
// wd_tb_streams.svh  Large programs, sustained throughput and build checks
// ============================================================================

class wd_tb_streams extends wd_tb_translation;

  localparam int          SUSTAIN_WINDOW = 2000;
  localparam int          SUSTAIN_GROUPS = 2600;
  localparam int          POOL_LOADS     = 40;
  localparam int          POOL_STORES    = 20;
  localparam int          POOL_GROUPS    = (POOL_LOADS + POOL_STORES) / DEC_WIDTH;
  localparam int          STORE_BUDGET   = FED_ENTRIES - DEC_WIDTH;
  localparam int          POINTER_SLOTS  = 32;
  localparam int          TARGET_LINES   = 16;
  localparam int          STORE_LINES    = 8;
  localparam int          CASES_SHOWN    = 10;
  localparam logic [63:0] TARGET_BASE    = wd_tb_gen::HEAP + 64'h2000;
  localparam logic [63:0] STORE_BASE     = wd_tb_gen::HEAP + 64'h3000;

  // Ports judged in the sustained window
  localparam int          PORT_LOAD0     = 0;
  localparam int          PORT_LOAD1     = 1;
  localparam int          PORT_STORE     = 2;
  localparam int          PORT_DECODE    = 3;
  localparam int          PORT_EARLY     = 4;
  localparam int          PORTS          = 5;

  longint                 port_offers[PORTS];
  longint                 port_accepts[PORTS];
  longint                 refusals;
  string                  first_refusal;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "sustained_throughput": test_sustained_throughput();
      default:                super.dispatch(name);
    endcase
  endtask

  // --------------------------------------------------------------------------
  // Sustained throughput
  // --------------------------------------------------------------------------

  // The pool is decoded ahead of the window and waits on one late register:
  // loads take it as base, so they stay PENDING at T2 and are never claimed,
  // and stores take it as data, so their addresses still resolve at decode.
  // The release must come after the last pool group's T2.
  function int sustained_pool(wd_tb_gen gen);
    int release_entry = slow_copy(gen, 23, 22, POOL_GROUPS + 8);
    int load_count = 0;
    int store_count = 0;
    for (int slot = 0; slot < POOL_LOADS + POOL_STORES; slot++) begin
      int entry;
      if (slot % 3 == 2) begin
        entry = gen.store(23, 20, 64 * ((store_count / 2) % STORE_LINES) + 16 + 8 * (store_count % 2));
        store_count++;
      end else begin
        entry = gen.load(24 + slot % 4, 23, 64 * ((load_count / 2) % TARGET_LINES) + 8 * (load_count % 2));
        load_count++;
      end
      if (slot % DEC_WIDTH == 0) gen.trace.group_length[entry] = DEC_WIDTH;
    end
    return release_entry;
  endfunction

  // Every group holds two sp-based loads of pointers and the back-end work
  // that uses them. The pointer loads are early, and each back-end load takes
  // its base from a pointer load of its own group, so its base is PENDING at
  // T2 and it is never claimed. Back-end loads use banks 0 and 1 in turn and
  // stores use banks 2 and 3, so no two accesses of a cycle share a bank.
  function void sustained_stream(wd_tb_gen gen);
    int store_count = 0;
    int load_count = 0;
    for (int group = 0; group < SUSTAIN_GROUPS; group++) begin
      int kind = group % 3;
      int first = kind == 1 ? 12 : 10;
      int slot = (2 * group) % POINTER_SLOTS;
      int entry;

      // Pointer loads
      entry = gen.load(first, 2, 8 * slot);
      gen.trace.group_length[entry] = DEC_WIDTH;
      void'(gen.load(first + 1, 2, 8 * (slot + 1)));

      // Back-end loads and stores
      void'(gen.load(5 + kind, first, 8 * (load_count % 2)));
      load_count++;
      if (kind == 0) begin
        void'(gen.load(6, first + 1, 8 * (load_count % 2)));
        load_count++;
      end else begin
        void'(gen.store(21, 20, 64 * ((store_count / 2) % STORE_LINES) + 16 + 8 * (store_count % 2)));
        store_count++;
      end
    end
  endfunction

  static function string port_name(int port);
    case (port)
      PORT_LOAD0:  return "ld0";
      PORT_LOAD1:  return "ld1";
      PORT_STORE:  return "st";
      PORT_DECODE: return "decode";
      default:     return "early";
    endcase
  endfunction

  function void sustained_offer(int port, bit valid, bit ready, longint window);
    int loads;
    int stores;
    if (!valid) return;
    port_offers[port]++;
    if (ready) begin
      port_accepts[port]++;
      return;
    end
    core.queue_use(loads, stores);
    sustained_refusal($sformatf("%s ready low in cycle %0d (window cycle %0d), LQ %0d and SQ %0d uncommitted",
                                port_name(port), cycle, window, loads, stores));
  endfunction

  function void sustained_refusal(string text);
    if (refusals == 0) first_refusal = text;
    if (refusals < CASES_SHOWN) $display("measure: refused, %s", text);
    refusals++;
  endfunction

  task test_sustained_throughput();
    wd_tb_gen   gen = new("sustained_throughput");
    wd_tb_uop   early_loads[$];
    wd_tb_uop   pool_uops[$];
    wd_tb_uop   release_uop;
    int         release_entry;
    int         pool_first;
    int         pool_last;
    int         pool_claimed = 0;
    int         pool_outside = 0;
    int         load_peak = 0;
    int         store_peak = 0;
    longint     window = 0;
    longint     full_offered = 0;
    longint     full_run = 0;
    longint     longest_run = 0;
    longint     decode_idle = 0;
    longint     held_by_core = 0;
    longint     early_results = 0;
    longint     early_late = 0;
    longint     l2_requests = 0;
    longint     bank_pairs = 0;
    longint     stack_backend = 0;
    logic [1:0] banks[NUM_LD_PIPES];
    watchdog = 400000;
    foreach (port_offers[p]) begin
      port_offers[p] = 0;
      port_accepts[p] = 0;
    end
    refusals = 0;

    // Pointer slots on the stack, each naming a resident heap line
    gen.setup();
    void'(gen.addi(2, 2, -512));
    void'(gen.addi(8, 2, 0));
    for (int slot = 0; slot < POINTER_SLOTS; slot++) begin
      logic [63:0] address = gen.regs[2] + 64'(8 * slot);
      logic [63:0] target = TARGET_BASE + 64'(64 * (slot % TARGET_LINES));
      gen.memory.write_word(address, target);
      gen.trace.initial_memory.write_word(address, target);
    end
    void'(gen.load_address(20, STORE_BASE));
    void'(gen.addi(21, 0, 77));

    // Warm every line and page of the stream. The first pass walks the
    // pages, and the second refills the micro-TLB from the DTLB, because an
    // early lookup that misses the DTLB starts no walk.
    void'(gen.load_address(22, TARGET_BASE));
    for (int pass = 0; pass < 2; pass++) begin
      for (int slot = 0; slot < POINTER_SLOTS; slot += 8) void'(gen.load(10, 2, 8 * slot));
      for (int line = 0; line < TARGET_LINES; line++) begin
        void'(gen.load(11, 22, 64 * line));
        void'(gen.load(11, 22, 64 * line + 8));
      end
      for (int line = 0; line < STORE_LINES; line++) void'(gen.store(21, 20, 64 * line + 16));
      pause(gen);
    end
    release_entry = sustained_pool(gen);
    pool_first = release_entry + 1;
    pool_last = gen.trace.insns.size() - 1;
    sustained_stream(gen);

    start_block();
    busy_system(0);
    core.issue_delay_pct = 0;
    core.bubble_pct = 0;
    core.commit_max = 4;
    core.commit_min = 4;
    core.lq_budget = LQ_ENTRIES;
    core.sq_budget = STORE_BUDGET;
    l2.req_ready_pct = 100;
    load_program(gen.trace);
    core.last_commit_cycle = cycle;
    while (!core.finished() && cycle < 300000) begin
      int holds = core.budget_holds;
      int early_slots = 0;
      bit load_offers;
      bit full;
      step();
      if (cycle - core.last_commit_cycle > stall_limit) begin
        log.error("watchdog", "no commit in the sustained run");
        break;
      end

      // The window opens when the pool's register is written back
      if (core.by_cycle.exists(cycle))
        foreach (core.by_cycle[cycle][i]) begin
          wd_tb_uop uop = core.by_cycle[cycle][i];
          if (uop.index == release_entry) release_uop = uop;
          if (uop.index >= pool_first && uop.index <= pool_last) pool_uops.push_back(uop);
          if (release_uop != null && release_uop.done && window < SUSTAIN_WINDOW &&
              uop.is_load() && uop.insn.rs1 == 2)
            early_loads.push_back(uop);
        end
      if (release_uop == null || !release_uop.done || window >= SUSTAIN_WINDOW) continue;
      window++;

      // Issue and decode ports
      foreach (vif.core_lsu_ld_issue[p])
        sustained_offer(p, vif.core_lsu_ld_issue[p].valid, vif.lsu_core_ld_issue_ready[p], window);
      sustained_offer(PORT_STORE, vif.core_lsu_st_issue.valid, vif.lsu_core_st_issue_ready, window);
      sustained_offer(PORT_DECODE, vif.core_lsu_dec_valid_d, vif.lsu_core_dec_ready_d, window);
      if (!vif.core_lsu_dec_valid_d) decode_idle++;
      if (vif.core_lsu_dec_valid_d && vif.lsu_core_dec_ready_d) begin
        int loads;
        int stores;
        core.queue_use(loads, stores);
        if (loads > load_peak) load_peak = loads;
        if (stores > store_peak) store_peak = stores;
      end
      if (core.budget_holds > holds) held_by_core++;

      // Bank and stack-line rules of the stimulus
      foreach (vif.core_lsu_ld_issue[p]) if (vif.core_lsu_ld_issue[p].valid) begin
        logic [63:0] address = vif.core_lsu_ld_issue[p].base +
                               {{32{vif.core_lsu_ld_issue[p].imm[31]}}, vif.core_lsu_ld_issue[p].imm};
        banks[p] = address[4:3];
        if (address >= wd_tb_gen::STACK_LOW && address < wd_tb_gen::KSTACK_TOP) stack_backend++;
      end
      if (vif.core_lsu_ld_issue[0].valid && vif.core_lsu_ld_issue[1].valid && banks[0] == banks[1])
        bank_pairs++;

      // Early loads offered, judged at their claim
      foreach (vif.core_lsu_dec_uop_d[slot])
        if (vif.core_lsu_dec_valid_d && vif.core_lsu_dec_uop_d[slot].valid &&
            vif.core_lsu_dec_uop_d[slot].op == OP_LOAD && vif.core_lsu_dec_uop_d[slot].rs1 == 5'd2)
          early_slots++;
      for (int p = 0; p < NUM_SC_PORTS; p++) if (vif.lsu_core_result[p].valid) early_results++;
      if (vif.lsu_l2_req.valid && vif.l2_lsu_req_ready) l2_requests++;

      // Full mix offered
      load_offers = vif.core_lsu_ld_issue[0].valid && vif.core_lsu_ld_issue[1].valid;
      full = load_offers && vif.core_lsu_st_issue.valid && early_slots == 2;
      full_offered += full;
      full_run = full ? full_run + 1 : 0;
      if (full_run > longest_run) longest_run = full_run;
    end
    repeat (50) step();

    // Claims of the early loads offered in the window
    foreach (early_loads[i]) begin
      wd_tb_uop uop = early_loads[i];
      port_offers[PORT_EARLY]++;
      if (uop.claim_seen && uop.claimed) begin
        port_accepts[PORT_EARLY]++;
        if (uop.result_seen && uop.result_cycle > uop.d_cycle + 6) early_late++;
      end else
        sustained_refusal($sformatf("early load of D %0d not claimed: %s", uop.d_cycle, uop.describe()));
    end

    // Pool uops are issued, never claimed, and only inside the window
    if (release_uop == null) log.error("test", "the pool's register was never written back");
    else if (pool_uops.size() != POOL_LOADS + POOL_STORES)
      log.error("test", $sformatf("%0d pool uops decoded, expected %0d", pool_uops.size(),
                                  POOL_LOADS + POOL_STORES));
    foreach (pool_uops[i]) begin
      wd_tb_uop uop = pool_uops[i];
      if (uop.claimed) pool_claimed++;
      if (!uop.issued || uop.issue_cycle < release_uop.done_cycle) pool_outside++;
    end

    measure("sustained_window_cycles", $sformatf("%0d", window));
    for (int p = 0; p < PORTS; p++) begin
      measure($sformatf("sustained_%s_offers", port_name(p)), $sformatf("%0d", port_offers[p]));
      measure($sformatf("sustained_%s_accepts", port_name(p)), $sformatf("%0d", port_accepts[p]));
    end
    measure("sustained_refusals", $sformatf("%0d", refusals));
    measure("sustained_full_mix_offered_pct", $sformatf("%0.1f", percent(full_offered, window)));
    measure("sustained_full_mix_longest_run", $sformatf("%0d", longest_run));
    measure("sustained_decode_held_by_core", $sformatf("%0d", held_by_core));
    measure("sustained_lq_peak", $sformatf("%0d", load_peak));
    measure("sustained_sq_peak", $sformatf("%0d", store_peak));
    measure("sustained_decode_idle", $sformatf("%0d", decode_idle));
    measure("sustained_backend_loads_per_cycle",
            $sformatf("%0.2f", real'(port_accepts[PORT_LOAD0] + port_accepts[PORT_LOAD1]) / real'(window)));
    measure("sustained_stores_per_cycle", $sformatf("%0.2f", real'(port_accepts[PORT_STORE]) / real'(window)));
    measure("sustained_early_per_cycle", $sformatf("%0.2f", real'(early_results) / real'(window)));
    measure("sustained_early_after_d6", $sformatf("%0d", early_late));
    measure("sustained_l2_requests", $sformatf("%0d", l2_requests));
    measure("sustained_same_bank_pairs", $sformatf("%0d", bank_pairs));
    measure("sustained_backend_stack_loads", $sformatf("%0d", stack_backend));

    // Stimulus
    if (window < SUSTAIN_WINDOW)
      log.error("test", $sformatf("stream ended after %0d of %0d window cycles", window, SUSTAIN_WINDOW));
    if (l2_requests > 0)
      log.error("test", $sformatf("%0d L2 requests in the window, lines were meant resident", l2_requests));
    if (pool_claimed > 0 || pool_outside > 0)
      log.error("test", $sformatf("pool: %0d uops claimed, %0d issued before the window or never",
                                  pool_claimed, pool_outside));

    // Without the stack cache every load returns on a back-end port
    if (!stack_cache && early_results > 0)
      log.error("result", $sformatf("%0d early-port results with no stack cache", early_results));

    // Target, full build only
    if (track_all && stack_cache && fed) begin
      if (bank_pairs > 0 || stack_backend > 0)
        log.error("test", $sformatf("%0d load pairs offered on one bank and %0d back-end stack loads in the window",
                                    bank_pairs, stack_backend));
      if (refusals > 0)
        log.error("target", $sformatf("%0d offers refused in the window, first: %s", refusals, first_refusal));
    end else begin
      $display("measure: reduced build, sustained figures reported without the target");
    end
    finish_counters();
  endtask

endclass
