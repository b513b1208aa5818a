// ============================================================================
// wd_tb_review3.svh  Review cases: start order, replays, claims, faults, reset
// ============================================================================

// One round of a test of this file and what the ports showed of it
class wd_tb_review3_round;

  int          number;
  int          kind;
  int          store = -1;
  int          access = -1;
  logic [37:0] store_line;
  logic [43:0] access_addr;
  int          loads[$];

  // Port events
  longint      request = -1;
  int          id = -1;
  longint      grant = -1;
  longint      start = -1;
  longint      offered = -1;

endclass

class wd_tb_review3;

  localparam logic [63:0] STORE_AREA  = wd_tb_ptw::RAM_VA + 64'h000d_8000;
  localparam logic [63:0] ATOMIC_AREA = wd_tb_ptw::RAM_VA + 64'h000d_9000;
  localparam logic [63:0] FLUSH_AREA  = wd_tb_ptw::RAM_VA + 64'h000d_a000;
  localparam logic [63:0] REPLAY_AREA = wd_tb_ptw::RAM_VA + 64'h000d_c000;
  localparam logic [63:0] DEVICE_AREA = wd_tb_ptw::IO_VA + 64'h3000;
  localparam logic [63:0] WIDE_BASE   = 64'h0000_0000_b100_0000;
  // Leaf PPN of 2^32, one page past the 44-bit physical address space
  localparam logic [63:0] WIDE_PA     = 64'h0000_1000_0000_0000;

  wd_tb_system          top;
  wd_tb_log             log;
  string                name;
  wd_tb_review3_round   rounds[$];
  wd_tb_uop             firsts[int];
  wd_tb_uop             latest[int];
  int                   hits[string];

  // Loads shown on the replay port, and the cycle each was first shown
  wd_tb_uop             shown[$];
  longint               shown_from[$];
  int                   withdrawn;

  // Rounds of the committed store lines and of their requests
  int                   flush_lines[logic [37:0]];
  int                   flush_ids[int];

  function new(wd_tb_tests env);
    void'($cast(top, env));
    log = env.log;
  endfunction

  task run(string test);
    name = test;
    case (test)
      "review_nc_after_store": test_nc_after_store();
      "review_replay_stands":  test_replay_stands();
      "review_atomic_claim":   test_atomic_claim();
      "review_flush_fed":      test_flush_fed();
      "review_fence_claim":    test_fence_claim();
      "review_wide_ppn":       test_wide_ppn();
      "review_reset_one_edge": test_reset_one_edge();
      default:                 log.error("test", $sformatf("no test named %s", test));
    endcase
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function void hit(string what);
    if (hits.exists(what)) hits[what]++;
    else hits[what] = 1;
  endfunction

  function int hit_count(string what);
    return hits.exists(what) ? hits[what] : 0;
  endfunction

  function void report();
    foreach (hits[what]) $display("measure: %s: %s %0d", name, what, hits[what]);
    $display("measure: %s: %0d rounds", name, rounds.size());
  endfunction

  function wd_tb_review3_round new_round(int kind);
    wd_tb_review3_round r = new();
    r.number = rounds.size();
    r.kind = kind;
    rounds.push_back(r);
    return r;
  endfunction

  function wd_tb_uop first_of(int index);
    return firsts.exists(index) ? firsts[index] : null;
  endfunction

  function wd_tb_uop last_of(int index);
    return latest.exists(index) ? latest[index] : null;
  endfunction

  task start(wd_tb_gen gen);
    top.start_block();
    top.busy_system(0);
    top.load_program(gen.trace);
    top.core.bubble_pct = 0;
    top.core.issue_delay_pct = 0;
    top.l2.snoop_pct = 0;
    top.ptw.ready_percent = 100;
  endtask

  // Runs the trace with the monitor of this class after each cycle
  task run_trace(longint limit);
    longint begin_cycle = top.cycle;
    top.core.last_commit_cycle = top.cycle;
    while (!top.core.finished()) begin
      top.step();
      watch();
      if (top.cycle - begin_cycle > limit) begin
        log.error("watchdog", $sformatf("trace not finished after %0d cycles (%0d of %0d decoded)", limit,
                                        top.core.next_index, top.core.trace.insns.size()));
        break;
      end
      if (top.cycle - top.core.last_commit_cycle > top.stall_limit) begin
        log.error("watchdog", $sformatf("no commit for %0d cycles, oldest %s", top.stall_limit,
                                        top.core.rob.size() > 0 ? top.core.rob[0].describe() : "none"));
        break;
      end
    end
    repeat (50) begin
      top.step();
      watch();
    end
  endtask

  // Stack lines read twice before the rounds. The first pass walks the
  // page into the DTLB and the second takes it into the micro-TLB, so the
  // loads of the rounds hit both and their lines are resident.
  function void warm_stack(wd_tb_gen gen, int count);
    for (int pass = 0; pass < 2; pass++) begin
      top.pause(gen);
      for (int i = 0; i < count; i++) void'(gen.load(16, 2, -256 - 64 * i));
    end
    top.pause(gen);
  endfunction

  // Loads of the listed trace indexes must be claimed at their last decode
  function void expect_claimed(wd_tb_review3_round r, string what);
    foreach (r.loads[i]) begin
      wd_tb_uop load = last_of(r.loads[i]);
      if (load == null || !load.claim_seen) begin
        log.error("test", $sformatf("round %0d: load %0d (%s) never decided", r.number, r.loads[i], what));
        continue;
      end
      if (load.claimed) hit("loads claimed");
      else log.error("claim", $sformatf("round %0d: load not claimed %s: %s", r.number, what, load.describe()));
    end
  endfunction

  // ==========================================================================
  // Per-cycle monitor
  // ==========================================================================

  function void watch();
    longint cycle = top.cycle;

    if (top.core.by_cycle.exists(cycle))
      foreach (top.core.by_cycle[cycle][i]) begin
        wd_tb_uop uop = top.core.by_cycle[cycle][i];
        if (uop.wrong_path) continue;
        latest[uop.index] = uop;
        if (!firsts.exists(uop.index)) firsts[uop.index] = uop;
      end

    case (name)
      "review_nc_after_store": foreach (rounds[i]) watch_start(rounds[i]);
      "review_replay_stands":  watch_replay();
      "review_flush_fed":      watch_flush_grants();
      default: ;
    endcase
  endfunction

  // ==========================================================================
  // Non-cacheable access behind a store that misses
  // ==========================================================================

  // A store to a cacheable line that no cache holds, then a non-cacheable
  // load or store. The access starts only after every older store has been
  // written to a cache (Interface Specification, sections 6.1 and 6.2). A
  // store is written no earlier than the cycle after the grant of its line,
  // so the start request and the non-cacheable request must both come later
  // than that grant. The L2 answers in 30 to 40 cycles.
  function void nc_round(wd_tb_gen gen, int kind);
    wd_tb_review3_round r = new_round(kind);
    logic [63:0]        line = STORE_AREA + 64'(64 * r.number);
    longint             offset = -1024 - 64 * r.number;
    logic [63:0]        device = DEVICE_AREA + 64'(8 * r.number);
    logic [63:0]        paddr;
    void'(gen.load_address(20, line));
    void'(gen.load_address(24, device));
    top.pause(gen);
    // Kind 1 stores through sp, to the stack cache where it is built
    if (kind == 1) begin
      r.store = gen.store(11, 2, offset);
      void'(wd_tb_ptw::translate(gen.regs[2] + 64'(offset), paddr));
    end else begin
      r.store = gen.store(11, 20, 8 * (r.number % 8));
      void'(wd_tb_ptw::translate(line, paddr));
    end
    r.store_line = paddr[43:6];
    void'(wd_tb_ptw::translate(device, paddr));
    r.access_addr = paddr[43:0];
    if (kind == 2) r.access = gen.store(12, 24, 0);
    else r.access = gen.load(12, 24, 0);
    void'(gen.addi(13, 12, 1));
  endfunction

  function void watch_start(wd_tb_review3_round r);
    longint     cycle = top.cycle;
    wd_l2_req_t req = top.vif.lsu_l2_req;
    wd_l2_rsp_t rsp = top.vif.l2_lsu_rsp;
    wd_tb_uop   store = first_of(r.store);
    if (store == null) return;
    if (r.request < 0 && req.valid && top.vif.l2_lsu_req_ready && req.op inside {L2_GETS, L2_GETM} &&
        req.addr[43:6] == r.store_line) begin
      r.request = cycle;
      r.id = int'(req.id);
    end
    if (r.request >= 0 && r.grant < 0 && rsp.valid && top.vif.lsu_l2_rsp_ready && rsp.last &&
        int'(rsp.id) == r.id && rsp.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M})
      r.grant = cycle;
    if (r.start < 0 && top.vif.lsu_core_start_req.valid) begin
      wd_tb_uop uop = top.core.find_live(int'(top.vif.lsu_core_start_req.rob_tag));
      if (uop != null && !uop.wrong_path && uop.index == r.access) r.start = cycle;
    end
    if (r.offered < 0 && req.valid && req.op inside {L2_NC_RD, L2_NC_WR} && req.addr == r.access_addr)
      r.offered = cycle;
  endfunction

  task test_nc_after_store();
    wd_tb_gen gen = new("review_nc_after_store");
    int       count = 12;
    top.watchdog = 300000;
    gen.setup();
    top.seed_page(gen, STORE_AREA);
    for (int i = 0; i < 64; i++) top.seed_word(gen, DEVICE_AREA + 64'(8 * i), {32'($urandom()), 32'($urandom())});
    // The stack page is in the micro-TLB and the DTLB before the rounds
    warm_stack(gen, 2);
    for (int number = 0; number < count; number++) nc_round(gen, number % 3);
    top.pause(gen);
    void'(gen.addi(16, 16, 1));

    start(gen);
    top.l2.min_latency = 30;
    top.l2.max_latency = 40;
    top.l2.req_ready_pct = 100;
    run_trace(200000);

    foreach (rounds[i]) begin
      wd_tb_review3_round r = rounds[i];
      string              what = $sformatf("round %0d (%s store, non-cacheable %s)", r.number,
                                           r.kind == 1 ? "sp" : "x20", r.kind == 2 ? "store" : "load");
      if (r.request < 0 || r.grant < 0 || r.start < 0 || r.offered < 0) begin
        log.error("test", $sformatf("%s: store line requested %0d, granted %0d, start request %0d, non-cacheable request %0d",
                                    what, r.request, r.grant, r.start, r.offered));
        continue;
      end
      if (r.start <= r.grant)
        log.error("start", $sformatf("%s: start request in %0d, before the older store could be written (its line requested in %0d, granted in %0d)",
                                     what, r.start, r.request, r.grant));
      else hit("start request after the store's grant");
      if (r.offered <= r.grant)
        log.error("start", $sformatf("%s: non-cacheable request offered in %0d, the older store's line granted in %0d",
                                     what, r.offered, r.grant));
    end
    report();
    top.expect_at_least("non-cacheable loads checked at commit", top.core.loads_checked, count * 2 / 3);
    top.finish_counters();
  endtask

  // ==========================================================================
  // A shown replay stands
  // ==========================================================================

  // A load with a KNOWN base waits behind a slow uop, and an invalidation
  // of its line is offered 1 to 7 cycles after its decode, so that it
  // meets it before and after its claim and its read. Once a load is shown
  // on the replay port, the port must show it or an older load in every
  // cycle until it is squashed (Interface Specification, section 3.5, a
  // mark shown in or before the cycle of the read's answer stands).
  function void replay_round(wd_tb_gen gen, int number);
    wd_tb_review3_round r = new_round(number % 3);
    int                 base;
    logic [63:0]        line;
    longint             offset;
    int                 entry;
    int                 slot = number / 3;
    case (r.kind)
      0: begin
        base = 2;
        offset = -512 - 64 * slot;
      end
      1: begin
        base = 8;
        offset = 64 * slot;
      end
      default: begin
        base = top.track_all ? 20 : 8;
        offset = top.track_all ? 64 * slot : 1024 + 64 * slot;
      end
    endcase
    line = gen.regs[base] + 64'(offset);
    top.pause(gen);
    void'(gen.load(16, base, offset));
    top.pause(gen);
    entry = top.hold_commit(gen, 60);
    gen.trace.group_length[entry] = 1;
    r.access = gen.load(17, base, offset + 8);
    gen.trace.group_length[r.access] = 2;
    gen.trace.snoop_delay[r.access] = number % 8;
    gen.trace.snoop_line[r.access] = wd_tb_directed::line_of(line);
    gen.trace.snoop_down[r.access] = 0;
    r.loads.push_back(r.access);
    r.loads.push_back(gen.load(18, base, offset + 16));
    void'(gen.addi(19, 0, number));
  endfunction

  function void watch_replay();
    longint     cycle = top.cycle;
    wd_replay_t replay = top.vif.lsu_core_replay;
    wd_tb_uop   now = replay.valid ? top.core.find_live(int'(replay.rob_tag)) : null;
    bit         known = 0;
    foreach (shown[i]) if (shown[i] == now) known = 1;
    if (now != null && now.is_load() && !known) begin
      shown.push_back(now);
      shown_from.push_back(cycle);
    end
    for (int i = shown.size() - 1; i >= 0; i--) begin
      wd_tb_uop load = shown[i];
      if (load.squashed || load.committed) begin
        if (load.squashed) hit("shown loads kept until their squash");
        shown.delete(i);
        shown_from.delete(i);
        continue;
      end
      if (shown_from[i] == cycle) continue;
      if (now == null || now.seq > load.seq) begin
        log.error("replay", $sformatf("load shown from %0d is not shown in %0d while live (port %s): %s",
                                      shown_from[i], cycle,
                                      now == null ? (replay.valid ? "names no live load" : "idle") :
                                      $sformatf("shows younger %s", now.describe()), load.describe()));
        withdrawn++;
        shown.delete(i);
        shown_from.delete(i);
      end
    end
  endfunction

  task test_replay_stands();
    wd_tb_gen gen = new("review_replay_stands");
    int       count = 48;
    top.watchdog = 300000;
    gen.setup();
    top.seed_page(gen, REPLAY_AREA);
    void'(gen.load_address(8, REPLAY_AREA));
    void'(gen.load_address(20, REPLAY_AREA + 64'h800));
    for (int number = 0; number < count; number++) replay_round(gen, number);
    top.pause(gen);
    void'(gen.addi(16, 16, 1));

    start(gen);
    run_trace(200000);

    foreach (rounds[i]) begin
      wd_tb_uop load = first_of(rounds[i].access);
      if (load == null) log.error("test", $sformatf("round %0d: load not decoded", i));
      else if (load.claim_seen && load.claimed) hit("rounds with the load claimed");
    end
    report();
    $display("measure: %s: %0d replays, %0d shown loads withdrawn", name, top.core.replays, withdrawn);
    top.expect_at_least("rounds with the load claimed", hit_count("rounds with the load claimed"), count / 2);
    top.expect_at_least("shown loads kept until their squash",
                        hit_count("shown loads kept until their squash") + withdrawn, count / 3);
    top.finish_counters();
  endtask

  // ==========================================================================
  // Loads behind an AMO or SC with a KNOWN base
  // ==========================================================================

  // An amoadd.d or sc.d with a KNOWN base (s0) waits for its data from a slow
  // uop, so it is not issued for about 40 cycles. sp-based loads of other
  // lines follow in its group or the next one. In FED builds the atomic's
  // address is formed at T2 and resolves it, so each load is claimed
  // (Interface Specification, sections 4.2 and 5.2). FED-off builds count
  // the atomic as a store in flight and drop each load in DROP_UNRESOLVED.
  function void atomic_round(wd_tb_gen gen, int number);
    wd_tb_review3_round r = new_round(number % 2);
    bit                 same_group = (number / 2) % 2 == 0;
    int                 entry;
    top.pause(gen);
    void'(gen.load_address(8, ATOMIC_AREA + 64'(64 * number)));
    void'(top.slow_copy(gen, 21, 11, 40));
    r.access = r.kind == 0 ? gen.amo("amoadd", 22, 8, 21) : gen.sc(22, 8, 21);
    gen.trace.group_length[r.access] = same_group ? 4 : 1;
    for (int i = 0; i < (same_group ? 3 : 0); i++) r.loads.push_back(gen.load(12 + i, 2, -256 - 64 * i));
    for (int group = 0; group < 2; group++) begin
      entry = gen.load(12, 2, -256 - 64 * (group + 1) + 8);
      gen.trace.group_length[entry] = 4;
      r.loads.push_back(entry);
      r.loads.push_back(gen.load(13, 2, -256 - 64 * group + 16));
      void'(gen.addi(14, 14, 1));
      void'(gen.addi(15, 15, 1));
    end
    void'(gen.alu("add", 23, 22, 12));
  endfunction

  task test_atomic_claim();
    wd_tb_gen gen = new("review_atomic_claim");
    int       count = 8;
    int       loads = 0;
    top.watchdog = 300000;
    gen.setup();
    top.seed_page(gen, ATOMIC_AREA);
    warm_stack(gen, 4);
    // The atomics' page must be in the micro-TLB too, or they resolve only
    // from the store pipe as a store there would
    for (int pass = 0; pass < 2; pass++) begin
      void'(gen.load_address(8, ATOMIC_AREA));
      void'(gen.load(16, 8, 0));
      top.pause(gen);
    end
    for (int number = 0; number < count; number++) atomic_round(gen, number);
    top.pause(gen);
    void'(gen.addi(16, 16, 1));

    start(gen);
    run_trace(200000);

    top.read_counters();
    foreach (rounds[i]) begin
      string what = rounds[i].kind == 0 ? "behind amoadd.d" : "behind sc.d";
      loads += rounds[i].loads.size();
      if (top.fed) expect_claimed(rounds[i], what);
      else foreach (rounds[i].loads[j]) begin
        wd_tb_uop load = last_of(rounds[i].loads[j]);
        if (load != null && load.claimed)
          log.error("claim", $sformatf("round %0d: claimed %s with FED off: %s", i, what, load.describe()));
      end
    end
    report();
    if (top.fed) begin
      top.expect_at_least("loads claimed", hit_count("loads claimed"), loads);
      if (top.counters["DROP_UNRESOLVED"] != 0)
        log.error("counters", $sformatf("DROP_UNRESOLVED is %0d, every store-queue uop had a KNOWN base",
                                        top.counters["DROP_UNRESOLVED"]));
    end else if (top.counters["DROP_UNRESOLVED"] < 64'(loads))
      log.error("counters", $sformatf("DROP_UNRESOLVED is %0d, %0d loads followed an atomic in flight",
                                      top.counters["DROP_UNRESOLVED"], loads));
    top.report_counters();
  endtask

  // ==========================================================================
  // Full flush with committed stores in the store queue
  // ==========================================================================

  // Sixteen stores to lines that no cache holds commit, while a slow uop
  // holds four younger stores uncommitted. The slow uop flushes at its
  // commit, with the sixteen stores still waiting for their grants (the L2
  // answers in 60 to 80 cycles). The four stores and 24 sp-based loads of
  // other lines are decoded again after the flush. The store queue holds
  // at most 20 uops, so the disambiguator does not overflow (Interface
  // Specification, section 5.2), and in FED builds every load is claimed.
  // FED-off builds claim no load before the sixteen lines are granted.
  function void flush_round(wd_tb_gen gen, int number);
    wd_tb_review3_round r = new_round(0);
    logic [63:0]        area = FLUSH_AREA + 64'(4096 * number);
    int                 entry;
    void'(gen.load_address(20, area));
    top.pause(gen);
    for (int i = 0; i < 16; i++) begin
      flush_lines[wd_tb_directed::line_of(area + 64'(64 * i))] = r.number;
      void'(gen.store(11, 20, 64 * i + 8 * (i % 8)));
    end
    entry = top.hold_commit(gen, 20);
    gen.trace.flush_at_commit[entry] = 1;
    r.access = entry;
    for (int i = 0; i < 4; i++) void'(gen.store(12, 2, 256 + 64 * i));
    for (int group = 0; group < 12; group++) begin
      int first = gen.load(13, 2, -256 - 64 * (group % 6) - 8 * (group / 6));
      gen.trace.group_length[first] = 4;
      r.loads.push_back(first);
      r.loads.push_back(gen.load(14, 2, -256 - 64 * (group % 6) - 8 * (group / 6) - 16));
      void'(gen.addi(15, 15, 1));
      void'(gen.addi(16, 16, 1));
    end
  endfunction

  function void watch_flush_grants();
    wd_l2_req_t req = top.vif.lsu_l2_req;
    wd_l2_rsp_t rsp = top.vif.l2_lsu_rsp;
    if (req.valid && top.vif.l2_lsu_req_ready && req.op inside {L2_GETS, L2_GETM} &&
        flush_lines.exists(req.addr[43:6]))
      flush_ids[int'(req.id)] = flush_lines[req.addr[43:6]];
    if (rsp.valid && top.vif.lsu_l2_rsp_ready && rsp.last && flush_ids.exists(int'(rsp.id)) &&
        rsp.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M}) begin
      rounds[flush_ids[int'(rsp.id)]].grant = top.cycle;
      flush_ids.delete(int'(rsp.id));
    end
  endfunction

  task test_flush_fed();
    wd_tb_gen gen = new("review_flush_fed");
    int       count = 2;
    int       loads = 0;
    top.watchdog = 300000;
    gen.setup();
    for (int number = 0; number < count; number++) top.seed_page(gen, FLUSH_AREA + 64'(4096 * number));
    // Stack lines of the loads and of the four stores are resident
    warm_stack(gen, 6);
    for (int i = 0; i < 4; i++) void'(gen.load(16, 2, 256 + 64 * i));
    for (int number = 0; number < count; number++) flush_round(gen, number);
    top.pause(gen);
    void'(gen.addi(16, 16, 1));

    start(gen);
    top.l2.min_latency = 60;
    top.l2.max_latency = 80;
    run_trace(200000);

    top.read_counters();
    foreach (rounds[i]) begin
      wd_tb_review3_round r = rounds[i];
      loads += r.loads.size();
      if (r.grant < 0) log.error("test", $sformatf("round %0d: no grant of the committed stores' lines", i));
      else if (!top.fed)
        foreach (r.loads[j]) begin
          wd_tb_uop load = last_of(r.loads[j]);
          if (load != null && load.claimed && load.d_cycle + 4 <= r.grant)
            log.error("claim", $sformatf("round %0d: load claimed in %0d with FED off, before the last grant of a committed store's line in %0d: %s",
                                         i, load.d_cycle + 4, r.grant, load.describe()));
        end
      if (top.fed) expect_claimed(r, "after a full flush with committed stores in the store queue");
    end
    report();
    top.expect_at_least("full flushes", top.core.flushes, count);
    if (top.fed) top.expect_at_least("loads claimed", hit_count("loads claimed"), loads);
    if (top.counters["DROP_OVERFLOW"] != 0)
      log.error("counters", $sformatf("DROP_OVERFLOW is %0d, at most 20 store-queue uops were in the store queue",
                                      top.counters["DROP_OVERFLOW"]));
    top.report_counters();
  endtask

  // ==========================================================================
  // Loads behind a fence
  // ==========================================================================

  // No store is in flight, a fence waits behind a slow uop, and sp-based
  // loads follow in its group and the next two. A fence has no address and
  // is never issued (Interface Specification, section 3.3), so it is not a
  // store in flight in condition 7 of section 5.2 on any build, and every
  // load is claimed.
  function void fence_round(wd_tb_gen gen, int number);
    wd_tb_review3_round r = new_round(number % 2);
    int                 entry;
    top.pause(gen);
    entry = top.hold_commit(gen, 50);
    gen.trace.group_length[entry] = 1;
    r.access = gen.fence();
    gen.trace.group_length[r.access] = r.kind == 0 ? 3 : 1;
    if (r.kind == 0) begin
      r.loads.push_back(gen.load(12, 2, -256 - 8 * (number % 8)));
      r.loads.push_back(gen.load(13, 2, -320 - 8 * (number % 8)));
    end
    for (int group = 0; group < 2; group++) begin
      entry = gen.load(12, 2, -384 - 64 * group - 8 * (number % 8));
      gen.trace.group_length[entry] = 4;
      r.loads.push_back(entry);
      r.loads.push_back(gen.load(13, 2, -256 - 64 * group - 16));
      void'(gen.addi(14, 14, 1));
      void'(gen.addi(15, 15, 1));
    end
  endfunction

  task test_fence_claim();
    wd_tb_gen gen = new("review_fence_claim");
    int       count = 8;
    int       loads = 0;
    top.watchdog = 300000;
    gen.setup();
    warm_stack(gen, 6);
    for (int number = 0; number < count; number++) fence_round(gen, number);
    top.pause(gen);
    void'(gen.addi(16, 16, 1));

    start(gen);
    run_trace(200000);

    top.read_counters();
    foreach (rounds[i]) begin
      loads += rounds[i].loads.size();
      expect_claimed(rounds[i], "behind a fence");
    end
    report();
    top.expect_at_least("loads claimed", hit_count("loads claimed"), loads);
    if (top.counters["DROP_UNRESOLVED"] != 0)
      log.error("counters", $sformatf("DROP_UNRESOLVED is %0d, no store was in flight",
                                      top.counters["DROP_UNRESOLVED"]));
    top.report_counters();
  endtask

  // ==========================================================================
  // Leaf PPN past the physical address space
  // ==========================================================================

  // Sv39 leaves whose PPN is 2^32. The permission checks of the leaf come
  // first and raise a page fault (13 for a load, 15 for a store). Only an
  // access that passes them takes the access fault of the wide PPN
  // (Interface Specification, section 8, causes 5 and 7). Each page is
  // accessed in S-mode before U-mode, so a faulting walk of the page has
  // been seen before the U-mode access.
  task test_wide_ppn();
    wd_tb_gen    gen = new("review_wide_ppn");
    logic [7:0]  flags[4] = '{wd_tb_translation::PTE_RWAD,                        // 0 supervisor
                              wd_tb_translation::PTE_RWAD | wd_tb_translation::PTE_U,  // 1 user
                              wd_tb_translation::PTE_V | wd_tb_translation::PTE_R |
                              wd_tb_translation::PTE_A | wd_tb_translation::PTE_D,   // 2 read only
                              wd_tb_translation::PTE_V | wd_tb_translation::PTE_R |
                              wd_tb_translation::PTE_W | wd_tb_translation::PTE_D};  // 3 not accessed
    logic [63:0] page[4];
    top.watchdog = 600000;
    gen.setup();
    gen.vmap = new();
    foreach (flags[k]) begin
      page[k] = WIDE_BASE + 64'(4096 * k) + 64'h40;
      gen.vmap.set(top.leaf(WIDE_BASE + 64'(4096 * k), PG_4K, WIDE_PA + 64'(4096 * k), flags[k], 1,
                            SATP_SV39));
    end
    top.data_registers(gen);
    wd_tb_ptw::live = gen.vmap.copy();

    // Supervisor, SUM clear
    top.touch(gen, page[0], 5, 7);
    top.touch(gen, page[1], 13, 15);
    top.touch(gen, page[2], 5, 15);
    top.touch(gen, page[3], 13, 15);

    // SUM opens the user page to supervisor accesses
    void'(top.write_status(gen, wd_tb_translation::STATUS_S | wd_tb_translation::STATUS_SUM));
    top.touch(gen, page[1], 5, 7);
    top.touch(gen, page[0], 5, 7);

    // User mode, with the bases formed before the privilege change
    top.wide(gen, 24, page[0]);
    top.wide(gen, 25, page[1]);
    top.wide(gen, 26, page[2]);
    top.wide(gen, 27, page[3]);
    void'(top.write_status(gen, wd_tb_translation::STATUS_U));
    for (int i = 0; i < 2; i++) begin
      void'(top.slow_copy(gen, 21, 24, 6));
      void'(gen.load_fault(10, 24, 8, 13));
      void'(gen.load_fault(11, 21, 16, 13));
      void'(gen.store_fault(22, 24, 16, 15));
      void'(gen.store_fault(22, 21, 24, 15, 2));
      void'(gen.load_fault(12, 25, 8, 5));
      void'(gen.store_fault(22, 25, 16, 7));
      void'(gen.load_fault(13, 26, 8, 13));
      void'(gen.store_fault(22, 26, 16, 15));
      void'(gen.load_fault(14, 27, 8, 13));
      void'(gen.store_fault(22, 27, 16, 15));
    end
    void'(top.write_status(gen, wd_tb_translation::STATUS_S));
    top.touch(gen, page[0], 5, 7);
    void'(gen.load(10, 2, -8));

    top.run_checked(gen);
    top.finish_counters();
  endtask

  // ==========================================================================
  // Reset for one rising edge in mid-traffic
  // ==========================================================================

  // Random traffic with misses, snoops and stack accesses, and rst_ni low
  // for exactly one rising edge (section 2.1 sets no minimum). The reset is
  // placed 0 to 3 cycles after a snoop is accepted, after a fill beat, after
  // a decode group or at a random cycle. A decode group, a snoop and a
  // register read are presented in the first cycle after reset, and every
  // ready must be high in it. Bound checkers stop the run on any failure.
  task test_reset_one_edge();
    wd_tb_gen    gen = new("review_reset_one_edge");
    logic [63:0] value;
    int          positions = 12;
    top.watchdog = 2000000;
    gen.random_program(60);
    top.start_block();
    top.busy_system(1);
    top.l2.snoop_pct = 20;
    top.load_program(gen.trace);
    for (int round = 0; round < positions; round++) begin
      int     kind = round % 6;
      int     after = kind < 4 ? kind : 0;
      longint limit;
      repeat (300 + 37 * round) top.step();
      top.l2.snoop_pct = 60;
      limit = top.cycle + 400;
      // Wait for the event of this position
      while (top.cycle < limit) begin
        top.step();
        if (kind < 4 && top.vif.l2_lsu_snp.valid && top.vif.lsu_l2_snp_ready) break;
        if (kind == 4 && top.vif.l2_lsu_rsp.valid && top.vif.lsu_l2_rsp_ready) break;
        if (kind == 5 && top.vif.core_lsu_dec_valid_d && top.vif.lsu_core_dec_ready_d) break;
      end
      if (top.cycle >= limit) log.error("test", $sformatf("position %0d: event of kind %0d not seen", round, kind));
      else hit($sformatf("resets placed after event kind %0d", kind));
      repeat (after) top.step();
      top.reset_block(0);
      top.core = new(top.vif, log, top.track_all, top.fed);
      top.busy_system(1);
      top.core.bubble_pct = 0;
      top.load_program(gen.trace);
      top.l2.snoop_pct = 100;
      top.core.reg_request = '{valid: 1, write: 0, addr: 8'h08, wdata: '0};
      top.core.reg_read_pending = 1;
      top.core.reg_read_done = 0;
      top.step();
      // Snoop ready rises only with a snoop offered (Interface Specification, section 7)
      if ((top.vif.l2_lsu_snp.valid && !top.vif.lsu_l2_snp_ready) || top.vif.lsu_core_ld_issue_ready != '1 ||
          !top.vif.lsu_core_st_issue_ready || !top.vif.lsu_l2_rsp_ready || !top.vif.lsu_core_dec_ready_d)
        log.error("reset", $sformatf("position %0d: ready low in the first cycle after reset (snoop %0d, load %b, store %0d, response %0d, decode %0d)",
                                     round, top.vif.lsu_l2_snp_ready, top.vif.lsu_core_ld_issue_ready,
                                     top.vif.lsu_core_st_issue_ready, top.vif.lsu_l2_rsp_ready,
                                     top.vif.lsu_core_dec_ready_d));
      if (!top.vif.core_lsu_dec_valid_d) log.error("test", $sformatf("position %0d: no decode group in the first cycle after reset", round));
      top.l2.snoop_pct = 20;
      top.step();
      if (!top.core.reg_read_done || top.core.reg_read_data[2:0] != {top.fed, top.stack_cache, top.track_all})
        log.error("regs", $sformatf("position %0d: CONFIG read in the first cycle after reset not answered correctly", round));
    end
    top.l2.snoop_pct = 3;
    top.run_program(600000);
    top.read_register(8'h08, value);
    if (value[2:0] != {top.fed, top.stack_cache, top.track_all})
      log.error("regs", $sformatf("CONFIG reads %h", value));
    report();
    top.read_counters();
    top.report_counters();
  endtask

endclass
