// ============================================================================
// wd_tb_victim.svh  Fill victim choice against a reserved line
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

class wd_tb_victim extends wd_tb_loadhold;

  // Round shape and the bound of the Interface Specification, section 7.1,
  // condition 1. The LR performs before it completes, so the SC start and
  // the reservation hold are measured from the completion with a margin for
  // that gap.
  localparam int VICTIM_ROUNDS     = 48;
  localparam int MISS_DELAY_STEPS  = 24;
  localparam int MISS_DELAY_FIRST  = 2;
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

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "evict_reserved_line": test_evict_reserved_line();
      default:               super.dispatch(name);
    endcase
  endtask

  virtual function void observe();
    super.observe();
    if (victim_watch) observe_victim();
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
  // first hit through 2 to 7 dependent uops from round to round, and the
  // SC to R follows it in program order. The L2 answers at a fixed 4 cycles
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
      void'(gen.load(17, 20, 0, size));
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

      // The SC must succeed when it starts within the bound of condition 1
      if (start <= HOLD_SURE) begin
        in_bound++;
        if (r.sc_failed)
          log.error("victim", $sformatf("round %0d: SC failed, its start granted %0d cycles after the LR completed",
                                        r.number, start));
      end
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
    expect_at_least("rounds with the fill during the hold after the last hit", reached, VICTIM_ROUNDS / 2);
    expect_at_least("SCs started within the bound", in_bound, VICTIM_ROUNDS / 2);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    finish_counters();
  endtask

endclass
