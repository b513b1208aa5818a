// ============================================================================
// wd_tb_streams.svh  Large programs, sustained throughput and build checks
// ============================================================================

class wd_tb_streams extends wd_tb_translation;

  localparam int          SUSTAIN_WINDOW = 2000;
  localparam int          SUSTAIN_GROUPS = 2600;
  localparam int          SUSTAIN_LEAD   = 64;
  localparam int          POINTER_SLOTS  = 32;
  localparam int          TARGET_LINES   = 16;
  localparam int          STORE_LINES    = 8;
  localparam logic [63:0] TARGET_BASE    = wd_tb_gen::HEAP + 64'h2000;
  localparam logic [63:0] STORE_BASE     = wd_tb_gen::HEAP + 64'h3000;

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
      gen.trace.group_length[entry] = 4;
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

  task test_sustained_throughput();
    wd_tb_gen gen = new("sustained_throughput");
    int       first_stream;
    int       window_start;
    longint   window = 0;
    longint   full_cycles = 0;
    longint   offered_cycles = 0;
    longint   full_offered = 0;
    longint   ready_low[3] = '{0, 0, 0};
    longint   decode_stalls = 0;
    longint   decode_idle = 0;
    longint   backend_loads = 0;
    longint   stores = 0;
    longint   early_results = 0;
    longint   l2_requests = 0;
    watchdog = 400000;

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

    // Warm every line of the stream
    for (int slot = 0; slot < POINTER_SLOTS; slot += 8) void'(gen.load(10, 2, 8 * slot));
    void'(gen.load_address(22, TARGET_BASE));
    for (int line = 0; line < TARGET_LINES; line++) begin
      void'(gen.load(11, 22, 64 * line));
      void'(gen.load(11, 22, 64 * line + 8));
    end
    for (int line = 0; line < STORE_LINES; line++) void'(gen.store(21, 20, 64 * line + 16));
    pause(gen);
    first_stream = gen.trace.insns.size();
    window_start = first_stream + 4 * SUSTAIN_LEAD;
    sustained_stream(gen);

    start_block();
    busy_system(0);
    core.issue_delay_pct = 0;
    core.bubble_pct = 0;
    core.commit_max = 4;
    core.commit_min = 4;
    l2.req_ready_pct = 100;
    load_program(gen.trace);
    core.last_commit_cycle = cycle;
    while (!core.finished() && cycle < 300000) begin
      int  loads_issued = 0;
      int  loads_offered = 0;
      int  early = 0;
      bit  store_issued;
      bit  store_offered;
      bit  presented;
      step();
      if (cycle - core.last_commit_cycle > stall_limit) begin
        log.error("watchdog", "no commit in the sustained run");
        break;
      end
      if (core.next_index <= window_start || window >= SUSTAIN_WINDOW) continue;
      window++;

      // Issue ports
      foreach (vif.core_lsu_ld_issue[p])
        if (vif.core_lsu_ld_issue[p].valid) begin
          loads_offered++;
          if (vif.lsu_core_ld_issue_ready[p]) loads_issued++;
          else ready_low[p]++;
        end
      store_offered = vif.core_lsu_st_issue.valid;
      store_issued = store_offered && vif.lsu_core_st_issue_ready;
      if (store_offered && !store_issued) ready_low[2]++;
      backend_loads += loads_issued;
      stores += store_issued;

      // Decode and early results
      presented = vif.core_lsu_dec_valid_d;
      if (presented && !vif.lsu_core_dec_ready_d) decode_stalls++;
      if (!presented) decode_idle++;
      for (int p = 0; p < 2; p++) if (vif.lsu_core_result[p].valid) early++;
      early_results += early;
      if (vif.lsu_l2_req.valid && vif.l2_lsu_req_ready) l2_requests++;

      // Mix of the cycle
      if (loads_issued == 2 && store_issued && presented && vif.lsu_core_dec_ready_d && early == 2)
        full_cycles++;
      if (loads_offered == 2 && store_offered && presented) begin
        offered_cycles++;
        if (loads_issued == 2 && store_issued && vif.lsu_core_dec_ready_d && early == 2) full_offered++;
      end
    end
    repeat (50) step();

    measure("sustained_window_cycles", $sformatf("%0d", window));
    measure("sustained_full_mix_pct", $sformatf("%0.1f", percent(full_cycles, window)));
    measure("sustained_offered_pct", $sformatf("%0.1f", percent(offered_cycles, window)));
    measure("sustained_full_mix_when_offered_pct", $sformatf("%0.1f", percent(full_offered, offered_cycles)));
    measure("sustained_ld0_ready_low", $sformatf("%0d", ready_low[0]));
    measure("sustained_ld1_ready_low", $sformatf("%0d", ready_low[1]));
    measure("sustained_st_ready_low", $sformatf("%0d", ready_low[2]));
    measure("sustained_decode_stalls", $sformatf("%0d", decode_stalls));
    measure("sustained_decode_idle", $sformatf("%0d", decode_idle));
    measure("sustained_backend_loads_per_cycle", $sformatf("%0.2f", real'(backend_loads) / real'(window)));
    measure("sustained_stores_per_cycle", $sformatf("%0.2f", real'(stores) / real'(window)));
    measure("sustained_early_per_cycle", $sformatf("%0.2f", real'(early_results) / real'(window)));
    measure("sustained_l2_requests", $sformatf("%0d", l2_requests));

    // Stimulus
    if (window < SUSTAIN_WINDOW)
      log.error("test", $sformatf("stream ended after %0d of %0d window cycles", window, SUSTAIN_WINDOW));
    if (l2_requests > 0)
      log.error("test", $sformatf("%0d L2 requests in the window, lines were meant resident", l2_requests));

    // Without the stack cache every load returns on a back-end port
    if (!stack_cache && early_results > 0)
      log.error("result", $sformatf("%0d early-port results with no stack cache", early_results));

    // Target, full build only
    if (track_all && stack_cache && fed) begin
      if (full_cycles < window)
        log.error("target", $sformatf("full mix in %0d of %0d window cycles", full_cycles, window));
      if (ready_low[0] + ready_low[1] + ready_low[2] > 0)
        log.error("target", $sformatf("issue ready low in %0d window cycles",
                                      ready_low[0] + ready_low[1] + ready_low[2]));
      if (decode_stalls > 0)
        log.error("target", $sformatf("decode stalled in %0d window cycles", decode_stalls));
    end else begin
      $display("measure: reduced build, sustained figures reported without the target");
    end
    finish_counters();
  endtask

endclass
