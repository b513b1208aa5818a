// ============================================================================
// wd_tb_snoopgap.svh  Invalidation sweep and release-AMO ordering tests
// ============================================================================

// One round of the invalidation sweep and what the ports showed of it
class wd_tb_gap_round;

  int          number;
  int          kind;
  int          planned;
  bit          calibration;
  int          target = -1;
  logic [37:0] line;
  logic [43:0] word;
  logic [63:0] old_value;
  logic [63:0] new_value;

  wd_tb_uop    first;
  longint      decode = -1;
  longint      issue = -1;
  int          pipe = -1;
  longint      result = -1;
  logic [63:0] value;
  bit          fault;
  longint      accepted = -1;
  longint      offered = -1;
  longint      answered = -1;
  longint      written = -1;
  longint      shown = -1;

endclass

// One round of the release-AMO test
class wd_tb_release_round;

  int          number;
  int          store = -1;
  int          amo = -1;
  logic [63:0] amo_pc;
  logic [37:0] lock_line;
  logic [37:0] data_line;
  logic [43:0] data_word;
  logic [63:0] data_value;
  int          grant_delay;

  wd_tb_uop    first_amo;
  bit          rl_driven;
  longint      getm_accepted = -1;
  int          getm_id = -1;
  bit          delayed;
  longint      data_granted = -1;
  longint      data_visible = -1;
  longint      amo_done = -1;
  longint      last_spin = -100;
  int          spins;
  int          held_seen;
  longint      free_seen = -1;
  bit          data_snooped;
  bit          data_checked;
  bit          reached;

endclass

class wd_tb_snoopgap extends wd_tb_review;

  localparam logic [63:0] GAP_AREA     = wd_tb_ptw::RAM_VA + 64'h0009_0000;
  localparam logic [63:0] RELEASE_AREA = wd_tb_ptw::RAM_VA + 64'h000d_0000;

  // Sweep shape
  localparam int KIND_PIPE0   = 0;
  localparam int KIND_PIPE1   = 1;
  localparam int KIND_EARLY   = 2;
  localparam int KINDS        = 3;
  localparam int SWEEP        = 16;
  localparam int WINDOW       = 12;
  localparam int CALIBRATE    = 30;
  localparam int BASE_DELAY   = 20;
  localparam int EARLY_LEAD   = 12;
  localparam int HOLD_CYCLES  = 130;
  localparam int SPIN_CYCLES  = 5;

  string             kind_names[KINDS] = '{"pipe0", "pipe1", "early"};

  // Sweep rounds by target record and by line
  bit                gap_watch;
  wd_tb_gap_round    gap_rounds[$];
  wd_tb_gap_round    gap_by_target[int];
  wd_tb_gap_round    gap_by_line[logic [37:0]];
  wd_tb_uop          gap_latest[int];
  int                early_latency = -1;

  // Release rounds by AMO record
  bit                release_watch;
  wd_tb_release_round release_rounds[$];
  wd_tb_release_round release_by_amo[int];
  wd_tb_release_round release_by_store[int];
  wd_tb_release_round release_active;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "snoop_gap_sweep":   test_snoop_gap_sweep();
      "amo_release_order": test_amo_release_order();
      default:             super.dispatch(name);
    endcase
  endtask

  // ==========================================================================
  // Run loop
  // ==========================================================================

  // Decodes are read after the core model has sampled the cycle
  task run_watched(longint limit);
    longint start = cycle;
    core.last_commit_cycle = cycle;
    while (!core.finished()) begin
      step();
      track_decodes();
      if (cycle - start > limit) begin
        log.error("watchdog", $sformatf("trace not finished after %0d cycles", limit));
        break;
      end
      if (cycle - core.last_commit_cycle > stall_limit) begin
        log.error("watchdog", $sformatf("no commit for %0d cycles, oldest %s", stall_limit,
                                        core.rob.size() > 0 ? core.rob[0].describe() : "none"));
        break;
      end
    end
    repeat (50) begin
      step();
      track_decodes();
    end
  endtask

  function void track_decodes();
    if (!core.by_cycle.exists(cycle)) return;
    foreach (core.by_cycle[cycle][i]) begin
      wd_tb_uop uop = core.by_cycle[cycle][i];
      if (uop.wrong_path) continue;
      if (gap_watch) begin
        gap_latest[uop.index] = uop;
        if (gap_by_target.exists(uop.index) && gap_by_target[uop.index].first == null) begin
          gap_by_target[uop.index].first = uop;
          gap_by_target[uop.index].decode = cycle;
        end
      end
      if (release_watch && release_by_store.exists(uop.index)) release_active = release_by_store[uop.index];
      if (release_watch && release_by_amo.exists(uop.index) &&
          release_by_amo[uop.index].first_amo == null)
        release_by_amo[uop.index].first_amo = uop;
    end
  endfunction

  virtual function void observe();
    super.observe();
    if (gap_watch) observe_gap();
    if (release_watch && release_active != null) observe_release(release_active);
  endfunction

  virtual function void adjust_core_drive(longint cycle);
    super.adjust_core_drive(cycle);
    if (gap_watch) write_after_answer(cycle);
    if (release_watch) begin
      mark_release_bits();
      if (release_active != null) drive_release(release_active, cycle);
    end
  endfunction

  // ==========================================================================
  // Invalidation sweep
  // ==========================================================================

  // A load of each kind reads a resident line while that line is invalidated
  // at the L2 snoop port, with the acceptance swept from SWEEP cycles before
  // to SWEEP cycles after the cycle the load's result leaves on a hit. The
  // second agent writes the line once the answer is taken, and commit is
  // held past the answer, so a load that returned the old data owes a
  // replay whatever the offset (Interface Specification, section 3.5).
  function wd_tb_gap_round gap_round(wd_tb_gen gen, int kind, int planned, bit calibration);
    wd_tb_gap_round r = new();
    logic [63:0]    target_va;
    logic [63:0]    paddr;
    int             hold;
    int             entry;
    r.number = gap_rounds.size();
    r.kind = kind;
    r.planned = planned;
    r.calibration = calibration;
    if (kind == KIND_EARLY) target_va = gen.regs[2] - 64'h800 + 64'(64 * (r.number % 64));
    else target_va = GAP_AREA + 64'(128 * r.number);
    void'(wd_tb_ptw::translate(target_va, paddr));
    r.line = paddr[43:6];
    r.word = paddr[43:0];
    r.old_value = gen.memory.read_word(target_va);
    r.new_value = ~r.old_value ^ 64'(r.number);

    // Lines resident before the round. The companion of a pipe 1 load is on
    // the next line and another bank, and issues in the same cycle.
    if (kind == KIND_EARLY) void'(gen.load(16, 2, longint'(target_va - gen.regs[2])));
    else begin
      void'(gen.load_address(20, target_va));
      void'(gen.load(16, 20, 0));
    end
    if (kind == KIND_PIPE1) void'(gen.load(16, 20, 64'h48));
    pause(gen);

    // One uop a group, so that decode follows the anchor by a fixed distance
    hold = hold_commit(gen, HOLD_CYCLES);
    gen.trace.group_length[hold] = 1;
    if (kind == KIND_EARLY) begin
      snoop_after(gen, hold, target_va, planned + EARLY_LEAD + 6);
      for (int i = 1; i < EARLY_LEAD; i++) begin
        entry = gen.addi(18, 18, 1);
        gen.trace.group_length[entry] = 1;
      end
      r.target = gen.load(17, 2, longint'(target_va - gen.regs[2]));
    end else begin
      entry = slow_copy(gen, 21, 20, BASE_DELAY);
      gen.trace.group_length[entry] = 1;
      snoop_after(gen, entry, target_va, planned + BASE_DELAY + 4);
      if (kind == KIND_PIPE1) begin
        entry = gen.load(18, 21, 64'h48);
        gen.trace.group_length[entry] = 1;
      end
      r.target = gen.load(17, 21, 0);
    end
    gen.trace.group_length[r.target] = 1;
    // Younger uops wait for the round to drain, so that no other load
    // takes a port in the window
    pause(gen);
    gap_rounds.push_back(r);
    gap_by_target[r.target] = r;
    gap_by_line[r.line] = r;
    return r;
  endfunction

  function void observe_gap();
    wd_tb_gap_round r;
    wd_tb_uop       uop;

    // Issue of the first instance, and its pipe
    foreach (core.load_port[p]) begin
      uop = core.load_port[p];
      if (uop == null || !vif.core_lsu_ld_issue[p].valid || !vif.lsu_core_ld_issue_ready[p]) continue;
      if (!gap_by_target.exists(uop.index) || gap_by_target[uop.index].first != uop) continue;
      r = gap_by_target[uop.index];
      if (r.issue < 0) begin
        r.issue = cycle;
        r.pipe = p;
      end
    end

    // First result of the first instance
    foreach (vif.lsu_core_result[p]) begin
      if (!vif.lsu_core_result[p].valid) continue;
      uop = core.find_live(int'(vif.lsu_core_result[p].rob_tag));
      if (uop == null || uop.wrong_path || !gap_by_target.exists(uop.index)) continue;
      r = gap_by_target[uop.index];
      if (r.first != uop || r.result >= 0) continue;
      r.result = cycle;
      r.value = vif.lsu_core_result[p].data;
      r.fault = vif.lsu_core_result[p].exc;
    end

    // Replay shown for the first instance
    if (vif.lsu_core_replay.valid) begin
      uop = core.find_live(int'(vif.lsu_core_replay.rob_tag));
      if (uop != null && !uop.wrong_path && gap_by_target.exists(uop.index)) begin
        r = gap_by_target[uop.index];
        if (r.first == uop && r.shown < 0) r.shown = cycle;
      end
    end

    // Invalidation accepted, answer offered and taken
    if (vif.l2_lsu_snp.valid && vif.lsu_l2_snp_ready && vif.l2_lsu_snp.op == SNP_INV &&
        gap_by_line.exists(vif.l2_lsu_snp.line)) begin
      r = gap_by_line[vif.l2_lsu_snp.line];
      if (r.accepted < 0) r.accepted = cycle;
    end
    if (vif.lsu_l2_srsp.valid && vif.lsu_l2_srsp.op inside {SRSP_ACK, SRSP_ACK_DATA} &&
        gap_by_line.exists(vif.lsu_l2_srsp.line)) begin
      r = gap_by_line[vif.lsu_l2_srsp.line];
      if (r.accepted >= 0 && r.offered < 0) r.offered = cycle;
      if (r.accepted >= 0 && r.answered < 0 && vif.l2_lsu_srsp_ready && vif.lsu_l2_srsp.last)
        r.answered = cycle;
    end
  endfunction

  // The second agent writes the doubleword in the cycle after it took the
  // answer, before the L2 model reads the data of any later grant
  function void write_after_answer(longint cycle);
    foreach (gap_rounds[i]) begin
      wd_tb_gap_round r = gap_rounds[i];
      if (r.answered < 0 || r.written >= 0 || cycle <= r.answered) continue;
      l2.memory.agent_write(64'(r.word), r.new_value, cycle, r.offered);
      r.written = cycle;
    end
  endfunction

  // Cycle in which the result of the round's load leaves on a hit: I+4 for
  // an issued load, D+6 for an early stack-cache hit, and the calibrated
  // distance for an early load into the data cache
  function longint hit_cycle(wd_tb_gap_round r);
    if (r.kind != KIND_EARLY) return r.issue < 0 ? -1 : r.issue + 4;
    if (r.decode < 0 || early_latency < 0) return -1;
    return r.decode + longint'(early_latency);
  endfunction

  function void calibrate_early();
    foreach (gap_rounds[i]) begin
      wd_tb_gap_round r = gap_rounds[i];
      if (r.kind != KIND_EARLY || !r.calibration) continue;
      if (r.first == null || !r.first.claimed || r.result < 0 || r.fault) continue;
      if (r.value !== r.old_value) continue;
      early_latency = int'(r.result - r.decode);
      break;
    end
    if (early_latency < 0) log.error("gap", "no early calibration round returned a claimed hit");
    else if (stack_cache && early_latency != 6)
      log.error("gap", $sformatf("early stack-cache hit returned at D+%0d, not D+6", early_latency));
  endfunction

  function void finish_gap_round(wd_tb_gap_round r, ref int reached[string][int],
                                 ref int outcome[string]);
    string    what = $sformatf("round %0d (%s, planned %0d)", r.number, kind_names[r.kind], r.planned);
    string    kind;
    wd_tb_uop last;
    longint   hit;
    int       offset;
    bit       stale;

    if (r.first == null || r.result < 0) begin
      log.error("gap", $sformatf("%s: the load gave no result", what));
      return;
    end
    if (r.fault) begin
      log.error("gap", $sformatf("%s: the load raised an exception", what));
      return;
    end
    if (r.accepted < 0 || r.answered < 0 || r.written < 0) begin
      log.error("gap", $sformatf("%s: invalidation accepted %0d, answered %0d, second agent write %0d",
                                 what, r.accepted, r.answered, r.written));
      return;
    end

    // Outcome from the first result, against the data before and after the write
    if (r.value === r.old_value) begin
      stale = 1;
      outcome[$sformatf("%s old data, replayed", kind_names[r.kind])]++;
      if (r.shown < 0)
        log.error("gap", $sformatf("%s: result in %0d carried the data from before the invalidation accepted in %0d (answer offered %0d), and no replay was shown for it",
                                   what, r.result, r.accepted, r.offered));
      // An invalidation is shown by the cycle after its answer is first
      // offered (Interface Specification, section 3.5)
      else if (r.shown > (r.offered + 1 > r.result ? r.offered + 1 : r.result))
        log.error("gap", $sformatf("%s: replay first shown in %0d, after the cycle following the answer offered in %0d and after the result in %0d",
                                   what, r.shown, r.offered, r.result));
      if (r.first.committed)
        log.error("gap", $sformatf("%s: the load committed the data from before the invalidation", what));
      if (r.result - 2 > r.answered)
        log.error("gap", $sformatf("%s: result in %0d carried the old data of a line given up in %0d",
                                   what, r.result, r.answered));
    end else if (r.value === r.new_value) begin
      stale = 0;
      outcome[$sformatf("%s new data", kind_names[r.kind])]++;
      if (r.result <= r.written)
        log.error("gap", $sformatf("%s: result in %0d carried data written in %0d", what, r.result,
                                   r.written));
    end else begin
      log.error("gap", $sformatf("%s: result %h is neither the old %h nor the new %h", what, r.value,
                                 r.old_value, r.new_value));
      return;
    end

    // The instance that commits holds the new data
    last = gap_latest.exists(r.target) ? gap_latest[r.target] : null;
    if (last == null || !last.committed)
      log.error("gap", $sformatf("%s: the load never committed", what));
    else if (last.value !== r.new_value)
      log.error("gap", $sformatf("%s: committed %h, the second agent wrote %h", what, last.value,
                                 r.new_value));
    if (stale && last == r.first)
      log.error("gap", $sformatf("%s: committed without a replay", what));

    // Position reached, by the pipe the load really used
    if (r.kind == KIND_EARLY) begin
      if (!r.first.claimed) begin
        outcome["early not claimed"]++;
        return;
      end
      kind = "early";
    end else begin
      if (r.first.claimed || r.pipe < 0) begin
        log.error("gap", $sformatf("%s: the load was not issued on a load port", what));
        return;
      end
      kind = kind_names[r.pipe];
    end
    hit = hit_cycle(r);
    if (hit < 0) return;
    offset = int'(r.accepted - hit);
    reached[kind][offset]++;
    $display("gap: %s: %s offset %0d, decode %0d, issue %0d, accepted %0d, offered %0d, result %0d with the %s data, replay shown %0d",
             what, kind, offset, r.decode, r.issue, r.accepted, r.offered, r.result,
             stale ? "old" : "new", r.shown);
  endfunction

  task test_snoop_gap_sweep();
    wd_tb_gen gen = new("snoop_gap_sweep");
    int       reached[string][int];
    int       outcome[string];
    string    span;
    watchdog = 600000;
    gen.setup();
    // The first load of each page walks and fills the micro-TLB
    for (logic [63:0] page = GAP_AREA; page < GAP_AREA + 64'h4000; page += 64'h1000) begin
      seed_page(gen, page);
      void'(gen.load_address(20, page));
      void'(gen.load(16, 20, 64'h40));
    end
    void'(gen.load(16, 2, -2048));
    pause(gen);

    for (int kind = 0; kind < KINDS; kind++) begin
      void'(gap_round(gen, kind, CALIBRATE, 1));
      for (int planned = -SWEEP; planned <= SWEEP; planned++) void'(gap_round(gen, kind, planned, 0));
    end

    start_block();
    busy_system(0);
    load_program(gen.trace);
    core.bubble_pct = 0;
    core.issue_delay_pct = 0;
    core.strict_replay = 1;
    l2.write_pct = 0;
    l2.srsp_ready_pct = 100;
    ptw.ready_percent = 100;
    gap_watch = 1;
    run_watched(500000);
    gap_watch = 0;

    calibrate_early();
    foreach (gap_rounds[i]) finish_gap_round(gap_rounds[i], reached, outcome);

    // Every offset of the window is reached by every kind
    for (int kind = 0; kind < KINDS; kind++) begin
      string name = kind_names[kind];
      int    low = 1000;
      int    high = -1000;
      int    missing = 0;
      if (reached.exists(name))
        foreach (reached[name][offset]) begin
          if (offset < low) low = offset;
          if (offset > high) high = offset;
        end
      for (int offset = -WINDOW; offset <= WINDOW; offset++)
        if (!reached.exists(name) || !reached[name].exists(offset)) begin
          log.error("gap", $sformatf("%s: no round accepted the invalidation %0d cycles from the hit result",
                                     name, offset));
          missing++;
        end
      span = {span, $sformatf(" %s %0d..%0d", name, low, high)};
      $display("measure: %s offsets reached %0d to %0d, %0d of the window -%0d..%0d missing", name,
               low, high, missing, WINDOW, WINDOW);
    end
    foreach (outcome[what]) $display("measure: %s: %0d rounds", what, outcome[what]);
    if (early_latency >= 0) $display("measure: early hit result at D+%0d", early_latency);
    measure("snoop_gap_offsets", span.substr(1, span.len() - 1));
    expect_at_least("loads checked against second-agent writes", core.agent_loads, gap_rounds.size());
    if (!stack_cache) note_absent("STACK_CACHE");
    finish_counters();
  endtask

  // ==========================================================================
  // Release AMO behind a buffered store (design review, row S2)
  // ==========================================================================

  // The lock word is 1 and the data word is on another line. The store to
  // the data line commits, and its GetM is answered late, so the store waits
  // in the commit buffer while the amoswap.w.rl that frees the lock is the
  // oldest uop. The second agent reads the lock line by downgrades while the
  // data GetM is open. Whenever the L2 receives the lock line with the lock
  // free, the data GetM must already be granted, and a read of the data line
  // then returns the stored value (Interface Specification, section 6.1).
  // In the last rounds the data word is the next doubleword of the lock
  // line, whose upgrade is answered late, and the answer that shows the lock
  // free must carry the stored data word with it.
  function void release_round(wd_tb_gen gen, int number, bit same_line);
    wd_tb_release_round r = new();
    logic [63:0]        lock_va = same_line ? RELEASE_AREA + 64'h1000 + 64'(128 * (number % 16)) :
                                  RELEASE_AREA + 64'(128 * number);
    logic [63:0]        data_va = same_line ? lock_va + 64'h8 : RELEASE_AREA + 64'h800 + 64'(128 * number);
    logic [63:0]        paddr;
    r.number = number;
    r.grant_delay = 30 + 7 * (number % 8);
    void'(wd_tb_ptw::translate(lock_va, paddr));
    r.lock_line = paddr[43:6];
    void'(wd_tb_ptw::translate(data_va, paddr));
    r.data_line = paddr[43:6];
    r.data_word = paddr[43:0];

    gen.memory.write_word(lock_va, 64'h1);
    gen.trace.initial_memory.write_word(lock_va, 64'h1);
    void'(gen.load_address(20, lock_va));
    void'(gen.load_address(21, data_va));
    void'(gen.addi(22, 0, 256 + number));
    r.data_value = 64'(256 + number);
    if (gen.memory.read_word(data_va) == r.data_value) begin
      gen.memory.write_word(data_va, 64'h0);
      gen.trace.initial_memory.write_word(data_va, 64'h0);
    end

    // Lock line held; on odd rounds the data line is held and snooped away
    // just before the store drains
    void'(gen.load(16, 20, 0));
    if (number % 2 == 1 && !same_line) void'(gen.load(17, 21, 8));
    pause(gen);
    r.store = gen.store(22, 21, 0);
    if (number % 2 == 1 && !same_line) snoop_after(gen, r.store, data_va, 1 + number % 3);
    r.amo = gen.amo("amoswap", 23, 20, 0, 2);
    r.amo_pc = gen.trace.insns[r.amo].pc;
    pause(gen);
    release_rounds.push_back(r);
    release_by_amo[r.amo] = r;
    release_by_store[r.store] = r;
  endfunction

  // The core model has no aq or rl, so the test sets rl on the decode port
  function void mark_release_bits();
    wd_dec_uop_t [DEC_WIDTH-1:0] group = vif.core_lsu_dec_uop_d;
    bit                          changed = 0;
    foreach (group[slot]) begin
      if (!group[slot].valid || group[slot].op != OP_AMO) continue;
      foreach (release_rounds[i])
        if (release_rounds[i].amo_pc == group[slot].pc) begin
          group[slot].rl = 1'b1;
          release_rounds[i].rl_driven = 1;
          changed = 1;
        end
    end
    if (changed) vif.core_lsu_dec_uop_d = group;
  endfunction

  function void drive_release(wd_tb_release_round r, longint cycle);
    // The data grant waits in the L2 model
    if (r.getm_accepted >= 0 && !r.delayed && cycle > r.getm_accepted) begin
      foreach (l2.responses[i]) begin
        wd_tb_l2_rsp_t held;
        if (l2.responses[i].op != RSP_GRANT_M || l2.responses[i].line[43:6] != r.data_line ||
            l2.responses[i].data_read)
          continue;
        held = l2.responses[i];
        l2.responses.delete(i);
        held.ready_at = r.getm_accepted + longint'(r.grant_delay);
        l2.push_response(held);
        r.delayed = 1;
        break;
      end
    end

    // The second agent spins on the lock while the data GetM is open, and
    // reads it once more after the AMO has completed. The spin pauses in
    // between, because a downgrade taken right after each grant of the lock
    // line restarts the atomic every time and it never completes.
    if (r.first_amo != null && r.free_seen < 0 && (r.data_visible < 0 || r.amo_done >= 0) &&
        cycle - r.last_spin >= SPIN_CYCLES && !l2.snoop_pending(r.lock_line)) begin
      l2.inject_snoop(r.lock_line, SNP_DOWN, 0);
      r.last_spin = cycle;
      r.spins++;
    end

    // Then it reads the data line
    if (r.free_seen >= 0 && !r.data_snooped && !l2.snoop_pending(r.data_line)) begin
      l2.inject_snoop(r.data_line, SNP_DOWN, 0);
      r.data_snooped = 1;
    end
  endfunction

  function void observe_release(wd_tb_release_round r);
    wd_l2_req_t  req = vif.lsu_l2_req;
    wd_l2_rsp_t  rsp = vif.l2_lsu_rsp;
    wd_l2_srsp_t srsp = vif.lsu_l2_srsp;
    wd_tb_uop    amo = r.first_amo;

    // Data GetM and its grant
    if (req.valid && vif.l2_lsu_req_ready && req.op == L2_GETM && req.addr[43:6] == r.data_line &&
        r.getm_accepted < 0) begin
      r.getm_accepted = cycle;
      r.getm_id = int'(req.id);
    end
    if (rsp.valid && vif.lsu_l2_rsp_ready && rsp.last && rsp.op == RSP_GRANT_M && !rsp.error &&
        r.getm_accepted >= 0 && r.data_granted < 0 && int'(rsp.id) == r.getm_id) begin
      r.data_granted = cycle;
      if (r.data_visible < 0) r.data_visible = cycle;
    end

    // The AMO is the oldest uncommitted uop while the store waits for its line
    if (amo != null && !amo.squashed) begin
      if (vif.core_lsu_commit.oldest_valid && vif.core_lsu_commit.oldest_tag == amo.dec.rob_tag &&
          r.data_visible < 0)
        r.reached = 1;
      if (vif.lsu_core_st_done.valid && vif.lsu_core_st_done.rob_tag == amo.dec.rob_tag &&
          r.amo_done < 0)
        r.amo_done = cycle;
    end

    if (!srsp.valid || !vif.l2_lsu_srsp_ready || srsp.beat != 0) return;

    // A store done in a held line reaches the L2 with the line's data
    if (srsp.line == r.data_line && srsp.op inside {SRSP_ACK_DATA, SRSP_PUTM} &&
        srsp.data[64*r.data_word[4:3]+:64] == r.data_value && r.data_visible < 0)
      r.data_visible = cycle;

    // The lock line reaches the L2 with data
    if (srsp.line == r.lock_line && srsp.op inside {SRSP_ACK_DATA, SRSP_PUTM}) begin
      if (srsp.data[31:0] != 32'h0) r.held_seen++;
      else if (r.free_seen < 0) begin
        r.free_seen = cycle;
        if (r.data_visible < 0)
          log.error("release", $sformatf("round %0d: the L2 received the lock free in %0d before the older store was visible (data GetM accepted %0d, not granted)",
                                         r.number, cycle, r.getm_accepted));
        if (r.data_line == r.lock_line && srsp.data[64*r.data_word[4:3]+:64] !== r.data_value)
          log.error("release", $sformatf("round %0d: the L2 received the lock free in %0d with the data word %h of the same line, the older store wrote %h",
                                         r.number, cycle, srsp.data[64*r.data_word[4:3]+:64], r.data_value));
      end
    end else if (srsp.line == r.lock_line && srsp.op == SRSP_ACK) r.held_seen++;

    // The data line read after the lock was seen free
    if (srsp.line == r.data_line && r.data_snooped && !r.data_checked &&
        srsp.op inside {SRSP_ACK, SRSP_ACK_DATA}) begin
      logic [63:0] value = srsp.op == SRSP_ACK_DATA ? srsp.data[64*r.data_word[4:3]+:64] :
                           l2.memory.read_word(64'(r.data_word));
      r.data_checked = 1;
      if (value !== r.data_value)
        log.error("release", $sformatf("round %0d: after the lock was seen free the data word holds %h, the older store wrote %h",
                                       r.number, value, r.data_value));
    end
  endfunction

  task test_amo_release_order();
    wd_tb_gen gen = new("amo_release_order");
    int       reached = 0;
    int       reached_same = 0;
    int       rounds = 16;
    int       same_rounds = 8;
    int       worst_wait = 0;
    watchdog = 600000;
    gen.setup();
    seed_page(gen, RELEASE_AREA);
    void'(gen.load_address(20, RELEASE_AREA));
    void'(gen.load(16, 20, 64'h40));
    pause(gen);
    for (int number = 0; number < rounds; number++) release_round(gen, number, 0);
    for (int number = rounds; number < rounds + same_rounds; number++) release_round(gen, number, 1);

    start_block();
    busy_system(0);
    load_program(gen.trace);
    core.issue_delay_pct = 0;
    l2.write_pct = 0;
    l2.grant_e_pct = 0;
    ptw.ready_percent = 100;
    release_watch = 1;
    run_watched(500000);
    release_watch = 0;

    foreach (release_rounds[i]) begin
      wd_tb_release_round r = release_rounds[i];
      string              what = $sformatf("round %0d", r.number);
      if (r.first_amo == null) begin
        log.error("release", $sformatf("%s: the AMO was never decoded", what));
        continue;
      end
      if (!r.rl_driven) log.error("release", $sformatf("%s: rl was not set on the decode port", what));
      if (r.data_visible < 0)
        log.error("release", $sformatf("%s: the older store never reached the L2 (data GetM accepted %0d, granted %0d)",
                                       what, r.getm_accepted, r.data_granted));
      if (r.free_seen < 0) log.error("release", $sformatf("%s: the L2 never received the lock free", what));
      else if (!r.data_checked)
        log.error("release", $sformatf("%s: the data line was not read after the lock was seen free", what));
      if (r.reached && r.lock_line == r.data_line) reached_same++;
      else if (r.reached) reached++;
      if (r.data_granted > r.getm_accepted && int'(r.data_granted - r.getm_accepted) > worst_wait)
        worst_wait = int'(r.data_granted - r.getm_accepted);
      $display("measure: %s: data GetM %0d granted %0d, AMO decoded %0d done %0d, lock seen free %0d, %0d spins, %0d answers with the lock held%s",
               what, r.getm_accepted, r.data_granted, r.first_amo.d_cycle, r.amo_done, r.free_seen,
               r.spins, r.held_seen, r.reached ? ", AMO oldest behind the buffered store" : "");
    end
    measure("amo_release_rounds", $sformatf("%0d of %0d with the AMO oldest behind the buffered store",
                                            reached, rounds));
    measure("amo_release_same_line_rounds", $sformatf("%0d of %0d with the AMO oldest behind the buffered store",
                                                      reached_same, same_rounds));
    expect_at_least("rounds with the AMO oldest while the older store waited for its line", reached,
                    rounds * 3 / 4);
    expect_at_least("same-line rounds with the AMO oldest while the older store waited for the upgrade",
                    reached_same, same_rounds * 3 / 4);
    finish_counters();
  endtask

endclass
