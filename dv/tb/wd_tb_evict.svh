// ============================================================================
// wd_tb_evict.svh  Evictions under atomic holds and busy snoop slots
// ============================================================================

// One AMO whose line is held while younger loads fill its set
class wd_tb_hold_round;

  int          number;
  int          entry;
  logic [37:0] line;
  longint      decoded = -1;
  longint      acked = -1;
  longint      done = -1;
  int          grants;
  int          set_fills;
  int          set_evictions;
  int          evictions_owed;
  int          evictions_ahead;
  longint      evicted = -1;

endclass

class wd_tb_evict extends wd_tb_lrsc;

  localparam logic [63:0] EVICT_AREA = wd_tb_ptw::RAM_VA + 64'h000c_0000;

  // Data-cache geometry and the bounds of the Interface Specification,
  // section 7
  localparam int DC_WAYS           = 8;
  localparam int HOLD_ROUNDS       = 48;
  localparam int L2_LATENCY        = 10;
  localparam int HIT_DELAY_FIRST   = 8;
  localparam int ATOMIC_HOLD_BOUND = 31;
  localparam int EVICT_SRSP_BOUND  = 80;
  localparam int MISS_DELAY_FIRST  = 4;
  localparam int MISS_DELAY_STEPS  = 16;
  localparam int VICTIM_LEAD       = 4;

  bit              hold_watch;
  wd_tb_hold_round hold_rounds[$];
  wd_tb_hold_round hold_by_entry[int];
  bit              hold_set_lines[int][logic [37:0]];

  // Ready snoop-response cycles so far, and per data-cache set the lines
  // whose grant acknowledgement was taken with the start of each eviction
  // the set owes
  bit              owed_watch;
  longint          srsp_ready_cycles;
  bit              set_lines[int][logic [37:0]];
  longint          owed_start[int][$];
  int              owed_checked;
  longint          owed_worst;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "evict_during_hold":  test_evict_during_hold();
      "evict_under_snoops": test_evict_under_snoops();
      default:              super.dispatch(name);
    endcase
  endtask

  static function int set_of(logic [37:0] line);
    return int'(line[5:0]);
  endfunction

  // Line k of a data-cache set in the area, one page apart
  function logic [63:0] set_line(int set, int k);
    return EVICT_AREA + 64'(4096 * k) + 64'(64 * set);
  endfunction

  virtual function void observe();
    super.observe();
    if (hold_watch) observe_hold();
    if (owed_watch) observe_owed();
  endfunction

  // ==========================================================================
  // Port monitors
  // ==========================================================================

  function bit eviction_start(output logic [37:0] line);
    wd_l2_srsp_t srsp = vif.lsu_l2_srsp;
    line = srsp.line;
    return srsp.valid && vif.l2_lsu_srsp_ready && !srsp.beat &&
           srsp.op inside {SRSP_PUTM, SRSP_EVICT};
  endfunction

  // Line of a grant acknowledgement taken in this cycle
  function bit ack_taken(output logic [37:0] line);
    wd_l2_ack_t ack = vif.lsu_l2_ack;
    line = '0;
    if (!ack.valid || !vif.l2_lsu_ack_ready || !l2.grant_line.exists(int'(ack.id))) return 0;
    line = l2.grant_line[int'(ack.id)];
    return 1;
  endfunction

  function void observe_hold();
    wd_st_done_t     done = vif.lsu_core_st_done;
    logic [37:0]     line;
    wd_tb_uop        uop;
    wd_tb_hold_round r;

    // Decodes of the AMOs, which the core model records after this monitor
    if (core.by_cycle.exists(cycle - 1))
      foreach (core.by_cycle[cycle - 1][i]) begin
        uop = core.by_cycle[cycle - 1][i];
        if (!uop.wrong_path && hold_by_entry.exists(uop.index) && hold_by_entry[uop.index].decoded < 0)
          hold_by_entry[uop.index].decoded = cycle;
      end

    // Grants of each AMO line after its decode
    if (vif.l2_lsu_rsp.valid && vif.lsu_l2_rsp_ready && vif.l2_lsu_rsp.last &&
        vif.l2_lsu_rsp.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M} && l2.responses.size() > 0)
      foreach (hold_rounds[i]) begin
        r = hold_rounds[i];
        if (r.decoded >= 0 && r.done < 0 && l2.responses[0].line[43:6] == r.line) r.grants++;
      end

    // The hold opens with the acknowledgement of the AMO line. Victims of
    // its set still owed then leave ahead of any victim chosen later. A fill
    // acknowledged in cycle a chose its victim by cycle a - 4, so a fill of
    // the set acknowledged up to 4 cycles after the AMO completed chose its
    // victim while the line was held.
    if (ack_taken(line)) begin
      hold_set_lines[set_of(line)][line] = 1;
      foreach (hold_rounds[i]) begin
        r = hold_rounds[i];
        if (r.decoded < 0 || set_of(line) != set_of(r.line)) continue;
        if (line == r.line && r.done < 0) begin
          r.acked = cycle;
          r.evictions_owed = hold_set_lines[set_of(line)].size() - DC_WAYS;
          if (r.evictions_owed < 0) r.evictions_owed = 0;
        end
        else if (line != r.line && r.acked >= 0 && (r.done < 0 || cycle <= r.done + VICTIM_LEAD)) r.set_fills++;
      end
    end

    // No eviction of a held line, while other lines of its set may leave
    if (eviction_start(line)) begin
      if (hold_set_lines.exists(set_of(line))) hold_set_lines[set_of(line)].delete(line);
      foreach (hold_rounds[i]) begin
        r = hold_rounds[i];
        if (r.acked < 0 || r.evicted >= 0 || set_of(line) != set_of(r.line)) continue;
        if (line == r.line) begin
          r.evicted = cycle;
          if (r.done < 0)
            log.error("hold", $sformatf("round %0d: %s of the AMO line %h in %0d, after its grant acknowledgement in %0d and before the AMO completed",
                                        r.number, vif.lsu_l2_srsp.op.name(), line, cycle, r.acked));
        end
        else begin
          r.evictions_ahead++;
          if (r.done < 0) r.set_evictions++;
        end
      end
    end

    // Completion
    if (!done.valid) return;
    uop = core.find_live(int'(done.rob_tag));
    if (uop == null || uop.wrong_path || !hold_by_entry.exists(uop.index)) return;
    r = hold_by_entry[uop.index];
    r.done = cycle;
  endfunction

  // An eviction becomes owed once a set holds one line more than its ways.
  // Its victim was chosen before that line's install, so the ready cycles
  // from the acknowledgement to the first beat of an eviction of the set
  // never exceed those the bound counts.
  function void observe_owed();
    logic [37:0] line;
    int          set;
    if (vif.l2_lsu_srsp_ready) srsp_ready_cycles++;
    if (ack_taken(line)) begin
      set = set_of(line);
      if (!set_lines.exists(set) || !set_lines[set].exists(line)) begin
        set_lines[set][line] = 1;
        if (set_lines[set].size() > DC_WAYS)
          owed_start[set].push_back(srsp_ready_cycles - longint'(vif.l2_lsu_srsp_ready));
      end
    end
    if (eviction_start(line)) begin
      longint waited;
      set = set_of(line);
      if (set_lines.exists(set) && set_lines[set].exists(line)) set_lines[set].delete(line);
      if (!owed_start.exists(set) || owed_start[set].size() == 0) return;
      waited = srsp_ready_cycles - owed_start[set].pop_front();
      owed_checked++;
      if (waited > owed_worst) owed_worst = waited;
      if (waited > EVICT_SRSP_BOUND)
        log.error("evict", $sformatf("%s of line %h in %0d after %0d ready snoop-response cycles, bound %0d",
                                     vif.lsu_l2_srsp.op.name(), line, cycle, waited, EVICT_SRSP_BOUND));
    end
  endfunction

  // ==========================================================================
  // AMO line held while younger loads fill its set
  // ==========================================================================

  // Each round takes a fresh data-cache set. Seven lines of it are made
  // resident, then an AMO misses on an eighth. Younger loads wait on slow
  // copies of their bases, then miss on eight more lines of the set and hit
  // the seven resident lines. The data cache starts no fill from the AMO's
  // install until the atomic engine lets it go, so the misses, whose bases
  // come early, leave a fill of the set waiting that chooses its victim in
  // the last cycles of the hold, while the hits sweep the AMO's install and
  // hold from round to round. The AMO must complete on the first grant of
  // its line, within 31 cycles of the grant acknowledgement, with no PutM or
  // eviction notice of its line in between and none chosen by a fill of the
  // set during the hold (Interface Specification, section 7), and every
  // value is checked against the reference model.
  task test_evict_during_hold();
    string    ops[4] = '{"amoadd", "amoswap", "amoor", "amomaxu"};
    wd_tb_gen gen = new("evict_during_hold");
    int       fills = 0;
    int       evictions = 0;
    int       reached = 0;
    int       completed = 0;
    int       worst_hold = -1;
    watchdog = 800000;
    gen.setup();
    for (int page = 0; page < 16; page++) seed_page(gen, EVICT_AREA + 64'(4096 * page));

    // Every page of the area is translated once, in a set no round uses,
    // so that no walk shifts the timing of a round
    for (int k = 0; k < 16; k++) begin
      void'(gen.load_address(21, set_line(63, k)));
      void'(gen.load(16, 21, 0));
    end
    pause(gen);

    for (int round = 0; round < HOLD_ROUNDS; round++) begin
      wd_tb_hold_round r = new();
      int              set = round;
      int              size = round % 2 == 0 ? 3 : 2;
      int              hit_delay = HIT_DELAY_FIRST + round;
      int              miss_delay = MISS_DELAY_FIRST + round % MISS_DELAY_STEPS;
      logic [63:0]     word = set_line(set, 0) + 64'(8 * (round % 8));

      for (int k = 1; k < DC_WAYS; k++) begin
        void'(gen.load_address(21, set_line(set, k)));
        void'(gen.load(16, 21, 0));
      end
      pause(gen);

      void'(gen.load_address(20, word));
      void'(gen.load_address(24, set_line(set, DC_WAYS)));
      void'(gen.load_address(25, set_line(set, 1)));
      void'(gen.addi(22, 0, round + 1));
      void'(hold_commit(gen, 2));
      r.number = round;
      r.line = line_of(word);
      r.entry = gen.amo(ops[round % 4], 23, 20, 22, size);
      hold_rounds.push_back(r);
      hold_by_entry[r.entry] = r;

      // Younger than the AMO, so that they do not hold back its start
      void'(slow_copy(gen, 26, 24, miss_delay));
      void'(slow_copy(gen, 27, 25, hit_delay));

      for (int k = 1; k < DC_WAYS; k++) begin
        void'(gen.load(18, 27, 8 * k));
        if (k < DC_WAYS - 1) move(gen, 27, 4096);
      end
      for (int k = 0; k < 8; k++) begin
        void'(gen.load(17, 26, 8 * k));
        if (k < 7) move(gen, 26, 4096);
      end
      // The read-back waits for rd of the AMO, so that it cannot miss on
      // the line first
      void'(gen.alu("sub", 28, 23, 23));
      void'(gen.alu("add", 28, 20, 28));
      void'(gen.load(19, 28, 0, size));
      pause(gen);
    end

    start_block();
    busy_system(0);
    l2.min_latency = L2_LATENCY;
    l2.max_latency = L2_LATENCY;
    l2.ack_ready_pct = 100;
    load_program(gen.trace);
    core.issue_delay_pct = 0;
    hold_watch = 1;
    run_program(600000);
    hold_watch = 0;

    foreach (hold_rounds[i]) begin
      wd_tb_hold_round r = hold_rounds[i];
      int              hold;
      if (r.done < 0) begin
        log.error("hold", $sformatf("round %0d: the AMO never completed", r.number));
        continue;
      end
      completed++;
      if (r.grants != 1)
        log.error("hold", $sformatf("round %0d: %0d grants of the AMO line before it completed, expected 1",
                                    r.number, r.grants));
      if (r.acked < 0) begin
        log.error("hold", $sformatf("round %0d: no grant acknowledgement of the AMO line seen",
                                    r.number));
        continue;
      end
      hold = int'(r.done - r.acked);
      if (hold > worst_hold) worst_hold = hold;
      if (hold > ATOMIC_HOLD_BOUND)
        log.error("hold", $sformatf("round %0d: completed %0d cycles after the grant acknowledgement, bound %0d",
                                    r.number, hold, ATOMIC_HOLD_BOUND));
      if (r.evicted >= 0 && r.evictions_ahead < r.evictions_owed + r.set_fills)
        log.error("hold", $sformatf("round %0d: AMO line %h evicted in %0d behind %0d other evictions of its set, but %0d were owed at its acknowledgement and %0d fills chose victims during its hold",
                                    r.number, r.line, r.evicted, r.evictions_ahead, r.evictions_owed, r.set_fills));
      if (r.set_fills > 0) reached++;
      fills += r.set_fills;
      evictions += r.set_evictions;
    end
    measure("evict_hold_set_fills", $sformatf("%0d of %0d holds with a fill of the AMO's set choosing its victim during the hold, %0d such fills, %0d other lines of the set evicted during the holds, longest hold %0d cycles",
                                              reached, completed, fills, evictions, worst_hold));
    expect_at_least("AMOs completed", completed, HOLD_ROUNDS);
    expect_at_least("holds with a fill of the AMO's set choosing its victim", reached, HOLD_ROUNDS / 2);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    finish_counters();
  endtask

  // ==========================================================================
  // Evictions while the L2 keeps both snoop slots busy
  // ==========================================================================

  // Each round stores to twelve lines of one data-cache set, so that four
  // dirty victims leave as PutM, and loads twelve lines of another, so that
  // four clean victims leave as notices. Meanwhile the L2 offers snoops of
  // lines this L1 does not hold back to back, and takes a snoop answer only
  // when the other open snoop has had time to answer as well, so that an
  // answer is ready at every message boundary while snoops are accepted. Every eviction must start within the bound of the Interface
  // Specification, section 7, counted at the ports from the grant
  // acknowledgement that made its set owe it, and every value is checked.
  task test_evict_under_snoops();
    wd_tb_gen gen = new("evict_under_snoops");
    int       rounds = 24;
    watchdog = 1500000;
    gen.setup();
    for (int page = 0; page < 16; page++) seed_page(gen, EVICT_AREA + 64'(4096 * page));
    for (int round = 0; round < rounds; round++) begin
      void'(gen.load_address(20, set_line(2 * round, 0) + 64'(8 * (round % 8))));
      void'(gen.load_address(21, set_line(2 * round + 1, 0) + 64'(8 * ((round + 3) % 8))));
      for (int k = 0; k < 12; k++) begin
        void'(gen.store(10 + k % 6, 20, 0));
        void'(gen.load(16 + k % 4, 21, 0));
        move(gen, 20, 4096);
        move(gen, 21, 4096);
      end
    end

    start_block();
    busy_system(0);
    l2.flood_pct = 100;
    l2.answer_pairs = 1;
    l2.srsp_ready_pct = 60;
    load_program(gen.trace);
    owed_watch = 1;
    run_program(1200000);
    owed_watch = 0;

    measure("evict_srsp_wait_max", $sformatf("%0d ready snoop-response cycles from the acknowledgement that made a set owe an eviction, %0d evictions checked, bound %0d",
                                             owed_worst, owed_checked, EVICT_SRSP_BOUND));
    $display("measure: %0d snoops answered, %0d flood snoops, %0d evictions, worst snoop %0d cycles",
             l2.snoops_answered, l2.flood_snoops, l2.evictions, l2.worst_snoop);
    expect_at_least("evictions", l2.evictions, rounds * 8);
    expect_at_least("evictions checked against the bound", owed_checked, rounds * 4);
    expect_at_least("snoops answered", l2.snoops_answered, 500);
    if (l2.worst_snoop > 8)
      log.error("target", $sformatf("snoop answered after %0d cycles, bound 8", l2.worst_snoop));
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    finish_counters();
  endtask

endclass
