// ============================================================================
// wd_tb_amospin.svh  Atomic progress under a spinning second agent
// ============================================================================

// One atomic, or one LR/SC pair, on a line the second agent spins on
class wd_tb_spin_round;

  int          number;
  string       name;
  bit          held;
  int          size;
  logic [63:0] word_va;
  logic [37:0] line;
  logic [43:0] paddr;
  logic [63:0] expected_memory;

  // Trace entries of the atomics, and what each must return
  int          entries[$];
  logic [63:0] expected_rd[$];

  bit          spinning;
  bit          stopped;
  longint      last_spin = -100;
  longint      last_done = -1;
  int          spins;
  int          getm;
  int          grants;
  longint      last_ack = -1;
  longint      lr_done = -1;
  longint      snoop_after_lr = -1;
  longint      sc_grant = -1;
  wd_l2_rsp_op_e grant_op[int];
  bit          holding;
  int          worst_hold = -1;

  // Per atomic: oldest, completion and returned value
  longint      oldest[$];
  longint      done[$];
  logic [63:0] value[$];
  bit          fault[$];
  int          acks[$];

endclass

class wd_tb_amospin extends wd_tb_spec;

  localparam logic [63:0] SPIN_AREA    = wd_tb_ptw::RAM_VA + 64'h0009_8000;
  localparam logic [63:0] OPERAND_AREA = SPIN_AREA + 64'h2000;

  // Spin shape and limits
  localparam int SPIN_TAIL    = 40;
  localparam int HOLD_BOUND   = 31;
  localparam int SETTLE_LIMIT = 500;

  // The reservation hold runs LRSC_HOLD (64) cycles from the second cycle
  // after the LR performs, which is before the LR completes. Half of it is
  // watched from the completion, whatever the completion delay.
  localparam int RESERVE_WATCH = 32;

  bit                spin_watch;
  bit                spin_drive;
  wd_tb_spin_round   spin_rounds[$];
  wd_tb_spin_round   spin_by_entry[int];
  int                spin_slot[int];
  longint            spin_oldest_seq[int];

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "amo_spin_progress": test_amo_spin_progress();
      "amo_lookup_flood":  test_amo_lookup_flood();
      default:             super.dispatch(name);
    endcase
  endtask

  // ==========================================================================
  // Rounds
  // ==========================================================================

  // x20 points at the word, x22 holds the operand. A line held in S is
  // brought in by a load, with the L2 granting only S, and the atomic then
  // upgrades it. A line not held is missed on by the atomic itself.
  function void spin_round(wd_tb_gen gen, string name, int size, bit held, int flood = 0,
                           int flood_delay = 0);
    wd_tb_spin_round r = new();
    int              number = spin_rounds.size();
    logic [63:0]     word_va = SPIN_AREA + 64'(128 * number) + 64'(8 * (number % 8));
    logic [63:0]     paddr;
    logic [63:0]     operand = {32'($urandom()), 32'($urandom())};
    int              entry;
    if (size == 2 && number % 2 == 1) word_va += 4;
    r.number = number;
    r.name = {name, size == 3 ? ".d" : ".w"};
    r.held = held;
    r.size = size;
    r.word_va = word_va;
    void'(wd_tb_ptw::translate(word_va, paddr));
    r.line = paddr[43:6];
    r.paddr = paddr[43:0];

    constant(gen, 22, operand, OPERAND_AREA + 64'(8 * number));
    void'(gen.load_address(20, word_va));
    if (held) void'(gen.load(16, 20, 0, size));
    pause(gen);

    if (name == "lrsc") begin
      entry = gen.lr(23, 20, size);
      r.entries.push_back(entry);
      entry = gen.sc(24, 20, 22, size);
      r.entries.push_back(entry);
    end else begin
      entry = gen.amo(name, 23, 20, 22, size);
      r.entries.push_back(entry);
    end
    foreach (r.entries[k]) begin
      r.expected_rd.push_back(gen.trace.insns[r.entries[k]].rd_value);
      r.oldest.push_back(-1);
      r.done.push_back(-1);
      r.value.push_back('0);
      r.fault.push_back(0);
      r.acks.push_back(0);
      spin_by_entry[r.entries[k]] = r;
      spin_slot[r.entries[k]] = k;
    end

    if (flood > 0) flood_loads(gen, flood, flood_delay);

    // The word read back through the core
    void'(gen.load(25, 20, 0, size));
    pause(gen);
    r.expected_memory = gen.memory.read_word({word_va[63:3], 3'b000});
    spin_rounds.push_back(r);
  endfunction

  // Two loads of the atomic's line and of the next one, then s0-based loads
  // of lines that left the stack cache. s0 comes from a mul that writes back
  // flood_delay cycles late, so the loads issue then. On a build with the
  // stack cache each of their misses makes its MSHR read the line out of the
  // data cache, two cycles of the shared pipe each.
  localparam int FLOOD_SPAN = 192;

  int flood_lines;

  function void flood_loads(wd_tb_gen gen, int count, int flood_delay);
    int offset;
    int entry;
    if (flood_lines % FLOOD_SPAN + count > FLOOD_SPAN)
      flood_lines += FLOOD_SPAN - flood_lines % FLOOD_SPAN;
    offset = 64 * (1 + flood_lines % FLOOD_SPAN);
    void'(gen.load(26, 20, 8));
    void'(gen.load(27, 20, 64));
    move(gen, 2, -offset);
    entry = gen.alu("mul", 8, 2, 30);
    gen.trace.insns[entry].wb_delay = flood_delay;
    for (int k = 0; k < count; k++) void'(gen.load(28 + k % 2, 8, -64 * k));
    move(gen, 2, offset);
    flood_lines += count;
  endfunction

  // ==========================================================================
  // Run loop and monitors
  // ==========================================================================

  task run_spin(longint limit);
    longint start = cycle;
    core.last_commit_cycle = cycle;
    while (!core.finished()) begin
      step();
      track_spin_decodes();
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
    repeat (SPIN_TAIL + 10) step();
  endtask

  // A round spins from the decode of its first atomic
  function void track_spin_decodes();
    if (!core.by_cycle.exists(cycle)) return;
    foreach (core.by_cycle[cycle][i]) begin
      wd_tb_uop uop = core.by_cycle[cycle][i];
      if (uop.wrong_path || !spin_by_entry.exists(uop.index)) continue;
      spin_by_entry[uop.index].spinning = 1;
    end
  endfunction

  virtual function void observe();
    super.observe();
    if (spin_watch) observe_spin();
  endfunction

  virtual function void adjust_core_drive(longint cycle);
    super.adjust_core_drive(cycle);
    if (spin_drive) drive_spin(cycle);
  endfunction

  // A downgrade of the line is kept waiting at every moment of the round,
  // with no pause around the atomic's grants, and one more is sent every
  // SPIN_CYCLES once the last one is answered
  function void drive_spin(longint cycle);
    foreach (spin_rounds[i]) begin
      wd_tb_spin_round r = spin_rounds[i];
      if (!r.spinning || r.stopped) continue;
      if (r.last_done >= 0 && cycle > r.last_done + SPIN_TAIL) begin
        r.stopped = 1;
        continue;
      end
      if (cycle - r.last_spin < SPIN_CYCLES || l2.snoop_pending(r.line)) continue;
      l2.inject_snoop(r.line, SNP_DOWN, 0);
      r.last_spin = cycle;
      r.spins++;
    end
  endfunction

  function void observe_spin();
    wd_l2_req_t      req = vif.lsu_l2_req;
    wd_st_done_t     done = vif.lsu_core_st_done;
    wd_tb_uop        uop;
    wd_tb_spin_round r;
    int              k;

    // Requests for the spun lines
    if (req.valid && vif.l2_lsu_req_ready && req.op == L2_GETM)
      foreach (spin_rounds[i])
        if (spin_rounds[i].spinning && spin_rounds[i].line == req.addr[43:6]) spin_rounds[i].getm++;
    if (vif.l2_lsu_rsp.valid && vif.lsu_l2_rsp_ready && vif.l2_lsu_rsp.last &&
        vif.l2_lsu_rsp.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M})
      foreach (spin_rounds[i])
        if (spin_rounds[i].spinning && l2.responses.size() > 0 &&
            l2.responses[0].line[43:6] == spin_rounds[i].line) begin
          spin_rounds[i].grant_op[int'(vif.l2_lsu_rsp.id)] = vif.l2_lsu_rsp.op;
          if (vif.l2_lsu_rsp.op == RSP_GRANT_M) spin_rounds[i].grants++;
        end

    // Grant acknowledgement of a spun line opens its hold
    if (vif.lsu_l2_ack.valid && vif.l2_lsu_ack_ready && l2.grant_line.exists(int'(vif.lsu_l2_ack.id)))
      foreach (spin_rounds[i]) begin
        r = spin_rounds[i];
        if (!r.spinning || r.last_done >= 0 || l2.grant_line[int'(vif.lsu_l2_ack.id)] != r.line)
          continue;
        // A line installed in S is never held, also for an LR
        foreach (r.entries[j])
          if (r.done[j] < 0) begin
            bit shared = r.grant_op.exists(int'(vif.lsu_l2_ack.id)) &&
                         r.grant_op[int'(vif.lsu_l2_ack.id)] == RSP_GRANT_S;
            if (shared) break;
            r.last_ack = cycle;
            r.holding = 1;
            r.acks[j]++;
            break;
          end
      end

    // No snoop of the line is accepted while it is held
    if (vif.l2_lsu_snp.valid && vif.lsu_l2_snp_ready)
      foreach (spin_rounds[i])
        if (spin_rounds[i].holding && spin_rounds[i].line == vif.l2_lsu_snp.line)
          log.error("spin", $sformatf("round %0d (%s): snoop of line %h accepted in %0d, after the grant acknowledgement in %0d and before the atomic completed",
                                      spin_rounds[i].number, spin_rounds[i].name, spin_rounds[i].line,
                                      cycle, spin_rounds[i].last_ack));

    // Start grant of the SC
    if (vif.lsu_core_start_req.valid && vif.core_lsu_start_grant) begin
      uop = core.find_live(int'(vif.lsu_core_start_req.rob_tag));
      if (uop != null && !uop.wrong_path && spin_by_entry.exists(uop.index) &&
          spin_by_entry[uop.index].entries.size() > 1 && spin_slot[uop.index] == 1)
        spin_by_entry[uop.index].sc_grant = cycle;
    end

    // First snoop of the line after the LR, checked when the SC completes
    if (vif.l2_lsu_snp.valid && vif.lsu_l2_snp_ready)
      foreach (spin_rounds[i]) begin
        r = spin_rounds[i];
        if (r.lr_done >= 0 && r.snoop_after_lr < 0 && r.line == vif.l2_lsu_snp.line)
          r.snoop_after_lr = cycle;
      end

    // Oldest uncommitted uop, once per instance
    if (vif.core_lsu_commit.oldest_valid) begin
      uop = core.find_live(int'(vif.core_lsu_commit.oldest_tag));
      if (uop != null && !uop.wrong_path && spin_by_entry.exists(uop.index) &&
          !spin_oldest_seq.exists(uop.seq))
        spin_oldest_seq[uop.seq] = cycle;
    end

    // Completion
    if (!done.valid) return;
    uop = core.find_live(int'(done.rob_tag));
    if (uop == null || uop.wrong_path || !spin_by_entry.exists(uop.index)) return;
    r = spin_by_entry[uop.index];
    k = spin_slot[uop.index];
    r.done[k] = cycle;
    r.oldest[k] = spin_oldest_seq.exists(uop.seq) ? spin_oldest_seq[uop.seq] : -1;
    r.value[k] = done.data;
    r.fault[k] = done.exc;
    if (r.holding) begin
      int hold = int'(cycle - r.last_ack);
      if (hold > r.worst_hold) r.worst_hold = hold;
      if (hold > HOLD_BOUND)
        log.error("spin", $sformatf("round %0d (%s): completed %0d cycles after the grant acknowledgement in %0d, bound %0d",
                                    r.number, r.name, hold, r.last_ack, HOLD_BOUND));
      r.holding = 0;
    end
    if (r.entries.size() > 1 && k == 0) r.lr_done = cycle;
    // The reservation hold keeps snoops of the line off at least until the
    // SC is granted its start
    if (r.entries.size() > 1 && k == 1 && r.snoop_after_lr >= 0 &&
        (r.sc_grant < 0 || r.snoop_after_lr <= r.sc_grant) &&
        r.snoop_after_lr < r.lr_done + RESERVE_WATCH)
      log.error("spin", $sformatf("round %0d (%s): snoop of line %h accepted in %0d, %0d cycles after the LR completed, SC start granted in %0d",
                                  r.number, r.name, r.line, r.snoop_after_lr, r.snoop_after_lr - r.lr_done,
                                  r.sc_grant));
    if (k == r.entries.size() - 1) r.last_done = cycle;
  endfunction

  // ==========================================================================
  // Final state of the spun lines
  // ==========================================================================

  // Each line is invalidated so that the L2 model holds its last data, then
  // every spun word is compared with the reference memory
  task settle_spun_lines();
    int waited = 0;
    bit pending = 1;
    spin_drive = 0;
    foreach (spin_rounds[i]) l2.inject_snoop(spin_rounds[i].line, SNP_INV, 0);
    while (pending && waited < SETTLE_LIMIT) begin
      step();
      waited++;
      pending = 0;
      foreach (spin_rounds[i]) if (l2.snoop_pending(spin_rounds[i].line)) pending = 1;
    end
    if (pending)
      log.error("spin", $sformatf("final invalidations of the spun lines not answered after %0d cycles",
                                  SETTLE_LIMIT));
    // A round whose atomics did not all complete is reported once, below
    foreach (spin_rounds[i]) begin
      wd_tb_spin_round r = spin_rounds[i];
      logic [63:0]     held = l2.memory.read_word({20'h0, r.paddr[43:3], 3'b000});
      if (r.last_done < 0) continue;
      if (l2.holds.exists(r.line) && l2.holds[r.line] != MESI_I)
        log.error("spin", $sformatf("round %0d (%s): line %h still listed in %s after its invalidation",
                                    r.number, r.name, r.line, l2.holds[r.line].name()));
      if (held !== r.expected_memory)
        log.error("spin", $sformatf("round %0d (%s): the L2 holds %h at %h, the reference model gives %h",
                                    r.number, r.name, held, r.paddr, r.expected_memory));
    end
  endtask

  // ==========================================================================
  // Atomics under a downgrade spin
  // ==========================================================================

  // The second agent reads the line of each atomic by downgrades for as long
  // as the atomic is in flight, so that a downgrade waits behind every grant
  // of the line and is presented in the cycle after its acknowledgement
  // (Interface Specification, sections 6.1, 6.2 and 7). Every atomic must
  // complete on the first grant of its line, within HOLD_BOUND cycles of the
  // acknowledgement and with no snoop of the line accepted in between. It
  // returns the old value, SC succeeds because the reservation hold keeps
  // the downgrades off until it completes, and the L2 ends with the
  // reference value. A line installed in S is not held, so an LR that
  // merges into a load's GetS completes on the grant of its upgrade.
  task test_amo_spin_progress();
    string    ops[5] = '{"amoswap", "amoadd", "amoor", "amoxor", "lrsc"};
    wd_tb_gen gen = new("amo_spin_progress");
    int       worst = -1;
    string    worst_round = "none";
    int       completed = 0;
    int       atomics = 0;
    int       requests = 0;
    int       worst_hold = -1;
    watchdog = 600000;
    gen.setup();
    seed_page(gen, SPIN_AREA);
    seed_page(gen, OPERAND_AREA);
    void'(gen.load_address(20, SPIN_AREA + 64'hfc0));
    void'(gen.load(16, 20, 0));
    void'(gen.load_address(20, OPERAND_AREA + 64'hfc0));
    void'(gen.load(16, 20, 0));
    pause(gen);
    for (int held = 1; held >= 0; held--)
      foreach (ops[i]) begin
        spin_round(gen, ops[i], 2, held);
        spin_round(gen, ops[i], 3, held);
      end

    start_block();
    busy_system(0);
    load_program(gen.trace);
    core.issue_delay_pct = 0;
    l2.write_pct = 0;
    l2.grant_e_pct = 0;
    ptw.ready_percent = 100;
    spin_watch = 1;
    spin_drive = 1;
    run_spin(200000);
    settle_spun_lines();
    spin_watch = 0;

    foreach (spin_rounds[i]) begin
      wd_tb_spin_round r = spin_rounds[i];
      string           state = "not held";
      string           what;
      if (r.held) state = "held in S";
      what = $sformatf("round %0d (%s, line %s)", r.number, r.name, state);
      if (!r.spinning) log.error("spin", $sformatf("%s: the atomic was never decoded", what));
      requests += r.getm;
      foreach (r.entries[k]) begin
        string part = "";
        int    latency;
        if (r.entries.size() > 1) part = k == 0 ? " LR" : " SC";
        atomics++;
        if (r.done[k] < 0) begin
          log.error("spin", $sformatf("%s%s: never completed (%0d GetM, %0d grants, %0d downgrades sent)",
                                      what, part, r.getm, r.grants, r.spins));
          continue;
        end
        if (r.fault[k]) begin
          log.error("spin", $sformatf("%s%s: completed with an exception", what, part));
          continue;
        end
        if (r.value[k] !== r.expected_rd[k])
          log.error("spin", $sformatf("%s%s: returned %h, the reference model gives %h", what, part,
                                      r.value[k], r.expected_rd[k]));
        if (r.oldest[k] < 0) begin
          log.error("spin", $sformatf("%s%s: completed without being seen oldest", what, part));
          continue;
        end
        completed++;
        latency = int'(r.done[k] - r.oldest[k]);
        if (latency > worst) begin
          worst = latency;
          worst_round = {what, part};
        end
        if (r.acks[k] > 1)
          log.error("spin", $sformatf("%s%s: %0d grants of its line acknowledged before it completed, not the first",
                                      what, part, r.acks[k]));
        if (r.worst_hold > worst_hold) worst_hold = r.worst_hold;
        $display("measure: %s%s: oldest %0d, done %0d, %0d cycles; %0d GetM, %0d grants, %0d downgrades sent",
                 what, part, r.oldest[k], r.done[k], latency, r.getm, r.grants, r.spins);
      end
    end
    measure("amo_spin_worst", $sformatf("%0d cycles from oldest to completion (%s), %0d from grant acknowledgement, %0d of %0d atomics completed, %0d GetM",
                                        worst, worst_round, worst_hold, completed, atomics, requests));
    expect_at_least("atomics completed", completed, atomics);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    finish_counters();
  endtask

  // ==========================================================================
  // Atomics behind a flood of MSHR lookups
  // ==========================================================================

  // Each amoadd.d misses on its own line and is granted it in M while two
  // younger loads of the line and its neighbour replay and 24 younger stack
  // loads miss, released at a delay swept from 8 to 96 cycles. The lookups of their MSHRs
  // and the downgrades of the spin compete with the atomic for the data
  // cache's shared pipe. The atomic must still complete within HOLD_BOUND
  // cycles of its grant acknowledgement (Interface Specification, section
  // 7.1), return the old value and leave the reference value in the L2.
  task test_amo_lookup_flood();
    wd_tb_gen gen = new("amo_lookup_flood");
    int       completed = 0;
    int       atomics = 0;
    int       worst_hold = -1;
    watchdog = 600000;
    gen.setup();
    seed_page(gen, SPIN_AREA);
    seed_page(gen, OPERAND_AREA);
    void'(gen.load_address(20, OPERAND_AREA + 64'hfc0));
    void'(gen.load(16, 20, 0));
    void'(gen.addi(30, 0, 1));
    pause(gen);
    flood_lines = 0;
    for (int delay = 8; delay <= 96; delay += 4) spin_round(gen, "amoadd", 3, 0, 24, delay);

    start_block();
    busy_system(0);
    load_program(gen.trace);
    core.issue_delay_pct = 0;
    l2.write_pct = 0;
    l2.grant_e_pct = 0;
    ptw.ready_percent = 100;
    spin_watch = 1;
    spin_drive = 1;
    run_spin(200000);
    settle_spun_lines();
    spin_watch = 0;

    foreach (spin_rounds[i]) begin
      wd_tb_spin_round r = spin_rounds[i];
      atomics++;
      if (r.done[0] < 0) begin
        log.error("flood", $sformatf("round %0d: never completed (%0d GetM, %0d grants)", r.number,
                                     r.getm, r.grants));
        continue;
      end
      if (r.fault[0]) begin
        log.error("flood", $sformatf("round %0d: completed with an exception", r.number));
        continue;
      end
      if (r.value[0] !== r.expected_rd[0])
        log.error("flood", $sformatf("round %0d: returned %h, the reference model gives %h", r.number,
                                     r.value[0], r.expected_rd[0]));
      if (r.acks[0] != 1)
        log.error("flood", $sformatf("round %0d: %0d grants of its line acknowledged before it completed",
                                     r.number, r.acks[0]));
      if (r.worst_hold > worst_hold) worst_hold = r.worst_hold;
      completed++;
    end
    measure("amo_flood_worst", $sformatf("%0d cycles from grant acknowledgement to completion, bound %0d, %0d of %0d atomics completed",
                                         worst_hold, HOLD_BOUND, completed, atomics));
    expect_at_least("atomics completed", completed, atomics);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    finish_counters();
  endtask

endclass
