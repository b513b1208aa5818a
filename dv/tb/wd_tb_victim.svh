// ============================================================================
// wd_tb_victim.svh  Fill victim choice against reserved and load-held lines
// ============================================================================

// One LR/SC pair whose reserved line is left least recently used
class wd_tb_victim_round;

  int          number;
  int          set;
  int          miss_delay;
  int          lr_entry;
  int          sc_entry;
  logic [37:0] reserved_line;
  logic [37:0] miss_line;
  longint      lr_done = -1;
  longint      sc_start = -1;
  longint      sc_done = -1;
  bit          sc_failed;
  longint      miss_acked = -1;
  longint      last_hit = -1;
  longint      reserved_evicted = -1;
  int          other_evictions;

endclass

// Two load misses behind a reserved line, the second filling the set while
// the first one's line is held for its load
class wd_tb_load_held_round;

  int          number;
  int          set;
  int          second_delay;
  int          lr_entry;
  int          sc_entry;
  int          miss_entry[2];
  logic [37:0] reserved_line;
  logic [37:0] miss_line[2];
  longint      lr_done = -1;
  longint      sc_done = -1;
  bit          sc_failed;
  longint      requested[2] = '{-1, -1};
  longint      result_decoded[2] = '{-1, -1};
  longint      grant_last[2] = '{-1, -1};
  longint      acked[2] = '{-1, -1};
  int          acks[2];
  int          acks_at_result[2] = '{-1, -1};
  longint      result[2] = '{-1, -1};
  longint      evicted[2] = '{-1, -1};
  longint      reserved_evicted = -1;
  logic [37:0] other_victims[$];

endclass

// The SC of a round may fail when it starts outside condition 1 of the
// Interface Specification, section 7.1. A failed SC stores nothing, so the
// load that reads its word back must then return what the LR read.
class wd_tb_victim_judge extends wd_tb_judge;

  wd_tb_log    log;
  wd_tb_core   core;
  int          read_back[int];
  logic [63:0] lr_value[int];
  int          failed;

  function new(wd_tb_log log);
    this.log = log;
  endfunction

  virtual function bit store_done(wd_tb_uop uop, wd_st_done_t done, longint cycle);
    if (!read_back.exists(uop.index) || done.exc) return 0;
    if (!done.has_data || done.data > 1) begin
      log.error("victim", $sformatf("SC data %h: %s", done.data, uop.describe()));
      return 1;
    end
    if (done.data == 1) begin
      failed++;
      core.expect_load(read_back[uop.index], lr_value[uop.index]);
    end
    uop.insn.rd_value = done.data;
    return 1;
  endfunction

endclass

class wd_tb_victim extends wd_tb_loadhold;

  // Round shape and the bound of the Interface Specification, section 7.1,
  // condition 1. The LR performs before it completes, so the SC start and
  // the reservation hold are measured from the completion with a margin for
  // that gap.
  localparam int VICTIM_ROUNDS     = 48;
  localparam int MISS_DELAY_STEPS  = 16;
  localparam int MISS_DELAY_FIRST  = 5;
  localparam int MISS_L2_LATENCY   = 4;
  localparam int LRSC_START_BOUND  = 63;
  localparam int LR_PERFORM_MARGIN = 4;
  localparam int HOLD_SURE         = LRSC_START_BOUND - LR_PERFORM_MARGIN;

  // A fill is installed at least 5 cycles after its tag compare, and its
  // acknowledgement is due the cycle after, so a fill acknowledged this
  // long after a hit's result chose its victim after that hit
  localparam int FILL_AFTER_HIT    = 6;

  bit                victim_watch;
  wd_tb_victim_round victim_rounds[$];
  wd_tb_victim_round victim_by_entry[int];
  wd_tb_victim_round victim_by_hit[int];

  // Load-held line rounds, and the shape of the second miss. A victim is
  // chosen in its fill's tag compare, at least 3 cycles before the install,
  // and the acknowledgement is taken no earlier than the cycle after the
  // install, so a fill acknowledged in cycle a chose its victim by a - 4.
  localparam int HELD_ROUNDS       = 48;
  localparam int SECOND_DELAY_MAX  = 3;
  localparam int LOAD_HOLD_CYCLES  = 16;
  localparam int PICK_BEFORE_ACK   = 4;

  bit                   held_watch;
  wd_tb_load_held_round held_rounds[$];
  wd_tb_load_held_round held_by_entry[int];

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "evict_reserved_line":  test_evict_reserved_line();
      "evict_load_held_line": test_evict_load_held_line();
      default:                super.dispatch(name);
    endcase
  endtask

  virtual function void observe();
    super.observe();
    if (victim_watch) observe_victim();
    if (held_watch) observe_load_held();
  endfunction

  // ==========================================================================
  // Port monitor
  // ==========================================================================

  function void observe_victim();
    wd_st_done_t       done = vif.lsu_core_st_done;
    logic [37:0]       line;
    wd_tb_uop          uop;
    wd_tb_victim_round r;

    // SC start grants
    if (vif.lsu_core_start_req.valid && vif.core_lsu_start_grant) begin
      uop = core.find_live(int'(vif.lsu_core_start_req.rob_tag));
      if (uop != null && !uop.wrong_path && victim_by_entry.exists(uop.index)) begin
        r = victim_by_entry[uop.index];
        if (uop.index == r.sc_entry && r.sc_start < 0) r.sc_start = cycle;
      end
    end

    // Results of the hits
    foreach (vif.lsu_core_result[p]) begin
      if (!vif.lsu_core_result[p].valid) continue;
      uop = core.find_live(int'(vif.lsu_core_result[p].rob_tag));
      if (uop != null && !uop.wrong_path && victim_by_hit.exists(uop.index))
        victim_by_hit[uop.index].last_hit = cycle;
    end

    // Install of the missing line
    if (ack_taken(line))
      foreach (victim_rounds[i]) begin
        r = victim_rounds[i];
        if (line == r.miss_line && r.miss_acked < 0) r.miss_acked = cycle;
      end

    // Victims of each round's set
    if (eviction_start(line))
      foreach (victim_rounds[i]) begin
        r = victim_rounds[i];
        if (r.lr_done < 0) continue;
        if (line == r.reserved_line) begin
          if (r.reserved_evicted < 0) r.reserved_evicted = cycle;
          if (r.sc_done < 0 && cycle <= r.lr_done + HOLD_SURE)
            log.error("victim", $sformatf("round %0d: %s of the reserved line %h in %0d, after the LR completed in %0d and before the SC completed",
                                          r.number, vif.lsu_l2_srsp.op.name(), line, cycle, r.lr_done));
        end else if (set_of(line) == r.set) begin
          r.other_evictions++;
        end
      end

    // LR and SC completions
    if (!done.valid) return;
    uop = core.find_live(int'(done.rob_tag));
    if (uop == null || uop.wrong_path || !victim_by_entry.exists(uop.index)) return;
    r = victim_by_entry[uop.index];
    if (uop.index == r.lr_entry) begin
      if (r.lr_done < 0) r.lr_done = cycle;
    end else if (r.sc_done < 0) begin
      r.sc_done = cycle;
      r.sc_failed = done.exc || done.data != 0;
    end
  endfunction

  // ==========================================================================
  // Reserved line as the pseudo-LRU victim
  // ==========================================================================

  // Each round takes a fresh data-cache set. Seven lines of it are made
  // resident, then an LR misses on an eighth (line R) and fills the last
  // free way. Younger loads that depend on the LR's result hit the seven
  // other lines in the reverse of their install order: the line installed
  // just before R alone, then the next two, then the remaining four, each
  // group waiting on a result of the one before. For ways filled in order
  // this leaves every node of the pseudo-LRU tree on R's path pointing at R.
  // A load misses on a ninth line of the set, its base taken after the
  // first hit through 5 to 8 dependent uops from round to round, and the
  // SC to R follows it in program order. With fewer uops the ninth fill
  // often comes before the last hits and takes one of their lines, and with
  // more the SC starts after the bound of condition 1. The L2 answers at a fixed 4 cycles
  // so that the fill and the SC start fit in the hold.
  // Rounds count when the fill is acknowledged both within the hold and long
  // enough after the last hit to have chosen its victim after it. While R is
  // reserved it must not be the victim of that fill (Interface
  // Specification, sections 7 and 7.1): no PutM or eviction notice of R may
  // be sent, another line of the set must leave instead, and the SC must
  // succeed when it starts within LRSC_HOLD - 1 cycles of the LR. Every
  // value is checked against the reference model.
  task test_evict_reserved_line();
    wd_tb_gen gen = new("evict_reserved_line");
    int       during_hold = 0;
    int       reached = 0;
    int       in_bound = 0;
    int       succeeded = 0;
    int       other_victims = 0;
    int       earliest_fill = -1;
    int       latest_fill = -1;
    int       worst_start = -1;
    int       late_succeeded = 0;
    int       late_failed = 0;
    wd_tb_victim_judge judge = new(log);
    watchdog = 800000;
    gen.setup();
    for (int page = 0; page < 16; page++) seed_page(gen, EVICT_AREA + 64'(4096 * page));

    // Every page of the area is translated once, in a set no round uses
    for (int k = 0; k <= DC_WAYS; k++) begin
      void'(gen.load_address(21, set_line(63, k)));
      void'(gen.load(16, 21, 0));
    end
    pause(gen);

    for (int round = 0; round < VICTIM_ROUNDS; round++) begin
      wd_tb_victim_round r = new();
      int                set = round;
      int                size = round < VICTIM_ROUNDS / 2 ? 3 : 2;
      int                offset = 8 * (round % 8);
      int                hit_entries[$];
      logic [63:0]       word = set_line(set, 0) + 64'(offset);

      r.number = round;
      r.set = set;
      r.miss_delay = MISS_DELAY_FIRST + (round % MISS_DELAY_STEPS) / 4;
      r.reserved_line = line_of(word);
      r.miss_line = line_of(set_line(set, DC_WAYS));

      // Lines 1 to 7 resident
      for (int k = 1; k < DC_WAYS; k++) begin
        void'(gen.load_address(21, set_line(set, k)));
        void'(gen.load(16, 21, 0));
      end
      pause(gen);

      // Bases of lines 1 to 8 in x6 to x13
      for (int k = 1; k <= DC_WAYS; k++) void'(gen.load_address(5 + k, set_line(set, k)));
      void'(gen.load_address(20, word));

      // LR misses on line R
      r.lr_entry = gen.lr(23, 20, size);
      void'(gen.addi(24, 23, 1));

      // Line 7 after the LR's result
      void'(gen.alu("sub", 14, 23, 23));
      void'(gen.alu("add", 15, 12, 14));
      hit_entries.push_back(gen.load(18, 15, offset));

      // Lines 6 and 5 after line 7, and the ninth line's base after a chain
      // of one-cycle uops swept in length. A slow copy would count its
      // delay from decode, well before the LR completes.
      void'(gen.alu("sub", 14, 18, 18));
      void'(gen.alu("add", 21, 11, 14));
      void'(gen.alu("add", 22, 10, 14));
      void'(gen.alu("add", 30, 13, 14));
      for (int step = 0; step < r.miss_delay; step++) void'(gen.alu("xor", 30, 30, 14));
      hit_entries.push_back(gen.load(16, 21, offset));
      hit_entries.push_back(gen.load(17, 22, offset));

      // Lines 4 to 1 after line 5, which issues no earlier than line 6
      void'(gen.alu("sub", 14, 17, 17));
      void'(gen.alu("add", 26, 9, 14));
      void'(gen.alu("add", 27, 8, 14));
      void'(gen.alu("add", 28, 7, 14));
      void'(gen.alu("add", 29, 6, 14));
      hit_entries.push_back(gen.load(16, 26, offset));
      hit_entries.push_back(gen.load(17, 27, offset));
      hit_entries.push_back(gen.load(18, 28, offset));
      hit_entries.push_back(gen.load(16, 29, offset));

      // Ninth line
      void'(gen.load(19, 30, offset));

      // SC to line R, then its word read back
      r.sc_entry = gen.sc(25, 20, 24, size);
      judge.read_back[r.sc_entry] = gen.load(17, 20, 0, size);
      judge.lr_value[r.sc_entry] = gen.trace.insns[r.lr_entry].memory_value;
      pause(gen);

      victim_rounds.push_back(r);
      victim_by_entry[r.lr_entry] = r;
      victim_by_entry[r.sc_entry] = r;
      foreach (hit_entries[i]) victim_by_hit[hit_entries[i]] = r;
    end

    start_block();
    busy_system(0);
    l2.min_latency = MISS_L2_LATENCY;
    l2.max_latency = MISS_L2_LATENCY;
    load_program(gen.trace);
    judge.core = core;
    core.judge = judge;
    core.issue_delay_pct = 0;
    victim_watch = 1;
    run_program(600000);
    victim_watch = 0;

    foreach (victim_rounds[i]) begin
      wd_tb_victim_round r = victim_rounds[i];
      int                start;
      int                fill;
      bit                reached_now;
      if (r.lr_done < 0 || r.sc_done < 0 || r.sc_start < 0) begin
        log.error("victim", $sformatf("round %0d: LR completion %0d, SC start grant %0d, SC completion %0d, one of them not seen",
                                      r.number, r.lr_done, r.sc_start, r.sc_done));
        continue;
      end
      start = int'(r.sc_start - r.lr_done);
      if (start > worst_start) worst_start = start;

      // The SC must succeed when it starts within the bound of condition 1.
      // Later it may fail, and the read-back load checks that it then
      // stored nothing.
      if (start <= HOLD_SURE) begin
        in_bound++;
        if (r.sc_failed)
          log.error("victim", $sformatf("round %0d: SC failed, its start granted %0d cycles after the LR completed",
                                        r.number, start));
      end else if (r.sc_failed) late_failed++;
      else late_succeeded++;
      if (!r.sc_failed) succeeded++;

      // A fill installed while the line is reserved and after every hit
      // chose its victim during the hold with no other fill of the set
      // pending, so R must stay and another line leaves. A fill that comes
      // before a hit can take that hit's line, whose refill may fall after
      // the hold and take R legally.
      if (r.miss_acked < 0) begin
        log.error("victim", $sformatf("round %0d: no grant acknowledgement of the ninth line %h seen",
                                      r.number, r.miss_line));
        continue;
      end
      fill = int'(r.miss_acked - r.lr_done);
      $display("round %0d: delay %0d, after the LR completed in %0d: last hit result %0d, ninth line acknowledged %0d, SC start %0d, SC completed %0d",
               r.number, r.miss_delay, r.lr_done, r.last_hit - r.lr_done, fill, start, r.sc_done - r.lr_done);
      if (fill <= 0 || fill > HOLD_SURE || r.miss_acked > r.sc_done) continue;
      during_hold++;
      reached_now = r.last_hit >= 0 && r.miss_acked >= r.last_hit + FILL_AFTER_HIT;
      if (reached_now) reached++;
      if (earliest_fill < 0 || fill < earliest_fill) earliest_fill = fill;
      if (fill > latest_fill) latest_fill = fill;
      if (!reached_now) continue;
      if (r.reserved_evicted >= 0)
        log.error("victim", $sformatf("round %0d: reserved line %h evicted in %0d by the fill of %h acknowledged in %0d during the hold",
                                      r.number, r.reserved_line, r.reserved_evicted, r.miss_line, r.miss_acked));
      if (r.other_evictions > 0) other_victims++;
      else
        log.error("victim", $sformatf("round %0d: no other line of set %0d evicted for the fill of %h",
                                      r.number, r.set, r.miss_line));
    end

    measure("evict_reserved_line", $sformatf("%0d of %0d rounds filled the reserved line's set during its hold, %0d of them after the last hit, %0d with another line evicted, fills %0d to %0d cycles after the LR, %0d SCs succeeded, %0d started within the bound, latest SC start %0d cycles after the LR",
                                             during_hold, VICTIM_ROUNDS, reached, other_victims, earliest_fill,
                                             latest_fill, succeeded, in_bound, worst_start));
    $display("measure: SCs started outside the bound %0d, succeeded %0d, failed %0d (judge saw %0d failures)",
             late_succeeded + late_failed, late_succeeded, late_failed, judge.failed);
    expect_at_least("rounds with the fill during the hold after the last hit", reached, VICTIM_ROUNDS / 2);
    expect_at_least("SCs started within the bound", in_bound, VICTIM_ROUNDS / 2);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    finish_counters();
  endtask

  // ==========================================================================
  // Load-held line as the victim a pick without load holds would take
  // ==========================================================================

  function void observe_load_held();
    wd_st_done_t          done = vif.lsu_core_st_done;
    logic [37:0]          line;
    wd_tb_uop             uop;
    wd_tb_load_held_round r;

    // First request of each missing line
    if (vif.lsu_l2_req.valid && vif.l2_lsu_req_ready && vif.lsu_l2_req.op inside {L2_GETS, L2_GETM})
      foreach (held_rounds[i]) begin
        r = held_rounds[i];
        for (int k = 0; k < 2; k++)
          if (vif.lsu_l2_req.addr[43:6] == r.miss_line[k] && r.requested[k] < 0)
            r.requested[k] = cycle;
      end

    // Last grant beat of each missing line
    if (vif.l2_lsu_rsp.valid && vif.lsu_l2_rsp_ready && vif.l2_lsu_rsp.last &&
        vif.l2_lsu_rsp.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M} && l2.responses.size() > 0)
      foreach (held_rounds[i]) begin
        r = held_rounds[i];
        for (int k = 0; k < 2; k++)
          if (l2.responses[0].line[43:6] == r.miss_line[k] && r.grant_last[k] < 0)
            r.grant_last[k] = cycle;
      end

    // Acknowledgements, one for each install
    if (ack_taken(line))
      foreach (held_rounds[i]) begin
        r = held_rounds[i];
        for (int k = 0; k < 2; k++)
          if (line == r.miss_line[k]) begin
            r.acks[k]++;
            if (r.acked[k] < 0) r.acked[k] = cycle;
          end
      end

    // Evictions of the round's set
    if (eviction_start(line))
      foreach (held_rounds[i]) begin
        r = held_rounds[i];
        if (r.lr_done < 0 || set_of(line) != r.set) continue;
        if (line == r.reserved_line) begin
          if (r.reserved_evicted < 0) r.reserved_evicted = cycle;
        end else if (line == r.miss_line[0]) begin
          if (r.evicted[0] < 0) r.evicted[0] = cycle;
        end else if (line == r.miss_line[1]) begin
          if (r.evicted[1] < 0) r.evicted[1] = cycle;
        end else begin
          r.other_victims.push_back(line);
        end
      end

    // Results of the two missing loads
    foreach (vif.lsu_core_result[p]) begin
      if (!vif.lsu_core_result[p].valid) continue;
      uop = core.find_live(int'(vif.lsu_core_result[p].rob_tag));
      if (uop == null || uop.wrong_path || !held_by_entry.exists(uop.index)) continue;
      r = held_by_entry[uop.index];
      for (int k = 0; k < 2; k++)
        if (uop.index == r.miss_entry[k] && r.result[k] < 0) begin
          r.result[k] = cycle;
          r.result_decoded[k] = uop.d_cycle;
          r.acks_at_result[k] = r.acks[k];
        end
    end

    // LR and SC completions
    if (!done.valid) return;
    uop = core.find_live(int'(done.rob_tag));
    if (uop == null || uop.wrong_path || !held_by_entry.exists(uop.index)) return;
    r = held_by_entry[uop.index];
    if (uop.index == r.lr_entry) begin
      if (r.lr_done < 0) r.lr_done = cycle;
    end else if (uop.index == r.sc_entry && r.sc_done < 0) begin
      r.sc_done = cycle;
      r.sc_failed = done.exc || done.data != 0;
    end
  endfunction

  // Each round sets up its data-cache set as evict_reserved_line does: seven
  // resident lines, the LR's line R in the last free way, and hits that
  // leave the pseudo-LRU tree pointing at R, here on lines 7 to 3 only. Two loads then miss on two more
  // lines of the set, their bases taken from the result that the last hits
  // wait on, the second 0 to 3 uops behind the first from round to round. The first fill
  // finds R held and takes the lowest other way. Its line is then held for
  // its load, its install leaves the tree on R, and the second fill, right
  // behind it, finds R held again. A pick that skipped only the shared hold
  // would take the first line here, and its load would miss again.
  // The case counts when the second fill chose its victim (by its
  // acknowledgement less 4 cycles) before the first load's result, within
  // LOAD_HOLD cycles of the first install, and while R was still reserved
  // within the bound of condition 1. Acknowledgements are always ready, so
  // each is taken in the cycle after its install. In such a round the first
  // line must not be evicted and its load must complete on its first
  // install (Interface Specification, sections 7 and 7.1), and R must never
  // leave during its hold. A round whose first load completes from a copy
  // decoded after its line was requested is left out, because that copy
  // merged into the MSHR of a squashed one. Every value is checked against
  // the reference model.
  task test_evict_load_held_line();
    wd_tb_gen gen = new("evict_load_held_line");
    int       complete = 0;
    int       merged = 0;
    int       reached = 0;
    int       second_victims = 0;
    int       earliest_pick = -1;
    int       latest_pick = -1;
    watchdog = 800000;
    gen.setup();
    for (int page = 0; page < 16; page++) seed_page(gen, EVICT_AREA + 64'(4096 * page));

    // Every page of the area is translated once, in a set no round uses
    for (int k = 0; k <= DC_WAYS + 1; k++) begin
      void'(gen.load_address(21, set_line(63, k)));
      void'(gen.load(16, 21, 0));
    end
    pause(gen);

    for (int round = 0; round < HELD_ROUNDS; round++) begin
      wd_tb_load_held_round r = new();
      int                   set = round;
      int                   size = round < HELD_ROUNDS / 2 ? 3 : 2;
      int                   offset = 8 * (round % 8);
      logic [63:0]          word = set_line(set, 0) + 64'(offset);

      r.number = round;
      r.set = set;
      r.second_delay = round % (SECOND_DELAY_MAX + 1);
      r.reserved_line = line_of(word);
      r.miss_line[0] = line_of(set_line(set, DC_WAYS));
      r.miss_line[1] = line_of(set_line(set, DC_WAYS + 1));

      // Lines 1 to 7 resident
      for (int k = 1; k < DC_WAYS; k++) begin
        void'(gen.load_address(21, set_line(set, k)));
        void'(gen.load(16, 21, 0));
      end
      pause(gen);

      // Bases of lines 1 to 8 in x6 to x13, line 9 in x31
      for (int k = 1; k <= DC_WAYS; k++) void'(gen.load_address(5 + k, set_line(set, k)));
      void'(gen.load_address(31, set_line(set, DC_WAYS + 1)));
      void'(gen.load_address(20, word));

      // LR misses on line R
      r.lr_entry = gen.lr(23, 20, size);
      void'(gen.addi(24, 23, 1));

      // Line 7 after the LR's result, lines 6 and 5 after line 7, lines 4
      // and 3 after line 5. Lines 1 and 2, in the two lowest ways, are not
      // loaded again, so their eviction replays no load of the round.
      void'(gen.alu("sub", 14, 23, 23));
      void'(gen.alu("add", 15, 12, 14));
      void'(gen.load(18, 15, offset));
      void'(gen.alu("sub", 14, 18, 18));
      void'(gen.alu("add", 21, 11, 14));
      void'(gen.alu("add", 22, 10, 14));
      void'(gen.load(16, 21, offset));
      void'(gen.load(17, 22, offset));
      void'(gen.alu("sub", 14, 17, 17));
      void'(gen.alu("add", 26, 9, 14));
      void'(gen.alu("add", 27, 8, 14));

      // Lines 8 and 9 after line 5 as well. Their fills choose victims at
      // least 10 cycles after the last hits issue, and the earlier start
      // keeps the second fill inside the reservation hold.
      void'(gen.alu("add", 30, 13, 14));
      void'(gen.alu("add", 31, 31, 14));
      for (int step = 0; step < r.second_delay; step++) void'(gen.alu("xor", 31, 31, 14));
      void'(gen.load(16, 26, offset));
      void'(gen.load(17, 27, offset));
      r.miss_entry[0] = gen.load(19, 30, offset);
      r.miss_entry[1] = gen.load(25, 31, offset);

      // SC to line R, then its word read back
      r.sc_entry = gen.sc(25, 20, 24, size);
      void'(gen.load(17, 20, 0, size));
      pause(gen);

      held_rounds.push_back(r);
      held_by_entry[r.lr_entry] = r;
      held_by_entry[r.sc_entry] = r;
      held_by_entry[r.miss_entry[0]] = r;
      held_by_entry[r.miss_entry[1]] = r;
    end

    start_block();
    busy_system(0);
    l2.min_latency = MISS_L2_LATENCY;
    l2.max_latency = MISS_L2_LATENCY;
    l2.ack_ready_pct = 100;
    load_program(gen.trace);
    core.issue_delay_pct = 0;
    held_watch = 1;
    run_program(600000);
    held_watch = 0;

    foreach (held_rounds[i]) begin
      wd_tb_load_held_round r = held_rounds[i];
      int                   first;
      int                   second;
      longint               pick_by;
      bit                   in_hold;
      bit                   reserved;

      if (r.lr_done < 0 || r.sc_done < 0 || r.acked[0] < 0 || r.acked[1] < 0 ||
          r.result[0] < 0 || r.result[1] < 0) begin
        log.error("victim", $sformatf("round %0d: LR completion %0d, SC completion %0d, acknowledgements %0d and %0d, load results %0d and %0d, one of them not seen",
                                      r.number, r.lr_done, r.sc_done, r.acked[0], r.acked[1],
                                      r.result[0], r.result[1]));
        continue;
      end
      complete++;
      first = r.acked[0] <= r.acked[1] ? 0 : 1;
      second = 1 - first;
      pick_by = r.acked[second] - PICK_BEFORE_ACK;

      // R must stay for as long as it is surely reserved
      if (r.reserved_evicted >= 0 && r.reserved_evicted <= r.lr_done + HOLD_SURE &&
          r.reserved_evicted <= r.sc_done)
        log.error("victim", $sformatf("round %0d: reserved line %h evicted in %0d, %0d cycles after the LR completed and before the SC completed",
                                      r.number, r.reserved_line, r.reserved_evicted,
                                      r.reserved_evicted - r.lr_done));

      // The second fill chose its victim after the first install (fills of
      // one cache never overlap) and, by its acknowledgement, before the
      // first load's result and within LOAD_HOLD cycles of that install
      in_hold = pick_by < r.result[first] &&
                pick_by <= r.acked[first] - 1 + LOAD_HOLD_CYCLES;
      reserved = r.acked[second] <= r.lr_done + HOLD_SURE && r.acked[second] <= r.sc_done;
      $display("round %0d: second delay %0d, after the LR completed in %0d: first line %0d acknowledged %0d, its load result %0d after %0d installs, second acknowledged %0d, SC completed %0d, first line evicted %0d, %0d other victims",
               r.number, r.second_delay, r.lr_done, first, r.acked[first] - r.lr_done,
               r.result[first] - r.lr_done, r.acks_at_result[first],
               r.acked[second] - r.lr_done, r.sc_done - r.lr_done,
               r.evicted[first] < 0 ? -1 : r.evicted[first] - r.lr_done, r.other_victims.size());
      if (!in_hold) continue;

      // A load decoded again after its line was requested, after a replay
      // or a flush, merges into the MSHR of its squashed copy and has no
      // hold of its own (Interface Specification, section 7.1)
      if (r.result_decoded[first] > r.requested[first]) begin
        merged++;
        continue;
      end
      if (r.evicted[first] >= 0)
        log.error("victim", $sformatf("round %0d: line %h, held for its load from the install acknowledged in %0d, evicted in %0d; the fill of %h, acknowledged in %0d, chose its victim before the load's result in %0d",
                                      r.number, r.miss_line[first], r.acked[first], r.evicted[first],
                                      r.miss_line[second], r.acked[second], r.result[first]));
      if (r.acks_at_result[first] != 1)
        log.error("victim", $sformatf("round %0d: load of line %h completed in %0d after %0d installs of its line, not on the first",
                                      r.number, r.miss_line[first], r.result[first],
                                      r.acks_at_result[first]));
      if (!reserved) continue;
      reached++;
      if (r.other_victims.size() >= 2) second_victims++;
      if (earliest_pick < 0 || r.acked[second] - r.lr_done < earliest_pick)
        earliest_pick = int'(r.acked[second] - r.lr_done);
      if (r.acked[second] - r.lr_done > latest_pick) latest_pick = int'(r.acked[second] - r.lr_done);
    end

    measure("evict_load_held_line", $sformatf("%0d of %0d rounds filled a load-held line's set during its hold while the reserved line was held, %0d of them with two other lines evicted, second fills acknowledged %0d to %0d cycles after the LR, %0d rounds complete, %0d left out because the first load was decoded again after its miss",
                                              reached, HELD_ROUNDS, second_victims, earliest_pick,
                                              latest_pick, complete, merged));
    expect_at_least("rounds with the second fill during the first line's load hold and the reservation",
                    reached, HELD_ROUNDS / 2);
    expect_at_least("rounds complete", complete, HELD_ROUNDS);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    finish_counters();
  endtask

endclass
