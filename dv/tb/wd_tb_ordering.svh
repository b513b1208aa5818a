// ============================================================================
// wd_tb_ordering.svh  Reservation, acquire and satp-destination rules
// ============================================================================

// One round of a test of this file and what the ports showed of it
class wd_tb_order_round;

  int          number;
  int          kind;
  int          size;
  bit          warm;
  bit          aq;
  bit          in_group;
  int          rd;

  // Records of the round
  int          lr = -1;
  int          fault = -1;
  int          sc = -1;
  int          atomic = -1;
  int          younger = -1;
  int          tlbsys = -1;
  int          near = -1;
  int          far = -1;

  logic [37:0] lock_line;
  logic [43:0] lock_word;
  logic [63:0] lock_new;
  logic [37:0] data_line;
  logic [43:0] data_word;
  logic [63:0] data_old;
  logic [63:0] data_new;

  // Port events
  longint      lr_grant = -1;
  longint      lr_fill = -1;
  longint      lr_done = -1;
  longint      sc_grant = -1;
  longint      sc_done = -1;
  longint      refetch = -1;
  longint      younger_result = -1;
  logic [63:0] younger_value;
  bit          data_snooped;
  longint      data_offered = -1;
  longint      data_written = -1;
  bit          lock_snooped;
  longint      lock_offered = -1;
  longint      lock_written = -1;
  longint      atomic_grant = -1;
  int          lock_id = -1;
  longint      lock_request = -1;
  bit          lock_seen_valid;
  logic [63:0] lock_seen;
  longint      atomic_done = -1;
  logic [63:0] atomic_value;
  wd_tb_uop    first_younger;
  wd_tb_uop    first_atomic;

endclass

// The AMO or LR of an acquire round returns the lock word that the grant of
// its line carried, since the second agent writes that word before it
class wd_tb_acquire_judge extends wd_tb_judge;

  wd_tb_log         log;
  wd_tb_order_round by_atomic[int];

  function new(wd_tb_log log);
    this.log = log;
  endfunction

  virtual function bit store_done(wd_tb_uop uop, wd_st_done_t done, longint cycle);
    wd_tb_order_round r;
    logic [63:0]      expected;
    if (!by_atomic.exists(uop.index)) return 0;
    r = by_atomic[uop.index];
    if (done.exc || !done.has_data) begin
      log.error("acquire", $sformatf("round %0d: atomic completed with exception %0d, data flag %0d: %s",
                                     r.number, done.cause, done.has_data, uop.describe()));
      return 1;
    end
    if (!r.lock_seen_valid) begin
      log.error("acquire", $sformatf("round %0d: atomic completed in %0d with no grant of its line after the second agent's write: %s",
                                     r.number, cycle, uop.describe()));
      return 1;
    end
    expected = wd_model_atomic::extend(r.lock_seen, r.size, 1);
    if (done.data !== expected)
      log.error("acquire", $sformatf("round %0d: atomic returned %h, its grant carried %h: %s", r.number,
                                     done.data, expected, uop.describe()));
    if (r.atomic_done < 0) begin
      r.atomic_done = cycle;
      r.atomic_value = done.data;
    end
    uop.insn.rd_value = done.data;
    return 1;
  endfunction

endclass

class wd_tb_ordering;

  localparam logic [63:0] FAULT_AREA   = wd_tb_ptw::RAM_VA + 64'h000c_8000;
  localparam logic [63:0] ACQUIRE_AREA = wd_tb_ptw::RAM_VA + 64'h000c_c000;
  localparam logic [63:0] DEVICE_AREA  = wd_tb_ptw::IO_VA + 64'h2000;
  localparam logic [63:0] SATP_VALUE   = {4'(SATP_SV39), 16'h0001, 44'h000_0004_0000};
  localparam int          ATOMIC_HOLD  = 32;
  localparam int          LRSC_HOLD    = 64;

  // Faulting uops between the LR and the SC
  localparam int MIS_LR      = 0;
  localparam int MIS_SC      = 1;
  localparam int MIS_AMO     = 2;
  localparam int DEV_LR      = 3;
  localparam int DEV_SC      = 4;
  localparam int DEV_AMO     = 5;
  localparam int PAGE_LR     = 6;
  localparam int PAGE_AMO    = 7;
  localparam int MIS_SC_SAME = 8;
  localparam int FAULT_KINDS = 9;

  string kind_names[FAULT_KINDS] = '{"misaligned LR", "misaligned SC", "misaligned AMO", "device LR",
                                     "device SC", "device AMO", "page-fault LR", "page-fault AMO",
                                     "misaligned SC to the reserved word"};

  wd_tb_system        top;
  wd_tb_log           log;
  string              name;
  wd_tb_order_round   rounds[$];
  wd_tb_order_round   by_record[int];
  wd_tb_uop           latest[int];
  wd_tb_uop           firsts[int];
  wd_tb_acquire_judge judge;
  int                 hits[string];
  int                 nc_requests;

  function new(wd_tb_tests env);
    void'($cast(top, env));
    log = env.log;
  endfunction

  task run(string test);
    name = test;
    case (test)
      "spec_fault_reservation": test_fault_reservation();
      "spec_amo_acquire":       test_acquire();
      "spec_tlbsys_rd":         test_tlbsys_rd();
      default:                  log.error("test", $sformatf("no test named %s", test));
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

  function wd_tb_order_round new_round(int kind);
    wd_tb_order_round r = new();
    r.number = rounds.size();
    r.kind = kind;
    rounds.push_back(r);
    return r;
  endfunction

  function void own(wd_tb_order_round r, int index);
    by_record[index] = r;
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

  // ==========================================================================
  // Per-cycle monitor
  // ==========================================================================

  function void watch();
    longint     cycle = top.cycle;
    wd_l2_req_t req = top.vif.lsu_l2_req;

    if (top.core.by_cycle.exists(cycle))
      foreach (top.core.by_cycle[cycle][i]) begin
        wd_tb_uop uop = top.core.by_cycle[cycle][i];
        if (uop.wrong_path) continue;
        latest[uop.index] = uop;
        if (!firsts.exists(uop.index)) firsts[uop.index] = uop;
        if (!by_record.exists(uop.index)) continue;
        if (by_record[uop.index].younger == uop.index && by_record[uop.index].first_younger == null)
          by_record[uop.index].first_younger = uop;
        if (by_record[uop.index].atomic == uop.index && by_record[uop.index].first_atomic == null)
          by_record[uop.index].first_atomic = uop;
      end

    // Start grants of the round's LR, SC or atomic
    if (top.vif.core_lsu_start_grant)
      foreach (top.core.rob[i]) begin
        wd_tb_uop         uop = top.core.rob[i];
        wd_tb_order_round r;
        if (int'(uop.dec.rob_tag) != top.core.grant_tag || uop.wrong_path || !by_record.exists(uop.index))
          continue;
        r = by_record[uop.index];
        if (uop.index == r.lr) r.lr_grant = cycle;
        if (uop.index == r.sc && r.sc_grant < 0) r.sc_grant = cycle;
        if (uop.index == r.atomic && r.atomic_grant < 0) r.atomic_grant = cycle;
      end

    if (req.valid && top.vif.l2_lsu_req_ready && req.op inside {L2_NC_RD, L2_NC_WR}) nc_requests++;
    foreach (rounds[i])
      case (name)
        "spec_fault_reservation": watch_fault(rounds[i]);
        "spec_amo_acquire":       watch_acquire(rounds[i]);
        default: ;
      endcase
  endfunction

  // ==========================================================================
  // Reservation across a faulting AMO, LR or SC
  // ==========================================================================

  // Each round reserves a fresh line with an LR, then runs one AMO, LR or
  // SC that faults on its address or its translation, then the SC of the
  // reserved word. The faulting uop performs nothing and leaves the
  // reservation (Interface Specification, section 6.1), so the reference
  // model expects the SC to succeed. No snoop is offered, and the test
  // fails a round that leaves conditions 1 and 2 of section 7.1, so that
  // the SC's success is owed. A load of the reserved word then reads what
  // the SC wrote, and loads around a misaligned AMO's target read what was
  // there before.
  function void fault_round(wd_tb_gen gen, int kind, int size);
    wd_tb_order_round r = new_round(kind);
    logic [63:0]      line = FAULT_AREA + 64'(128 * r.number);
    logic [63:0]      word = line + 64'(8 * (r.number % 4)) + 64'(size == 2 ? 4 * (r.number % 2) : 0);
    int               offset = size == 3 ? 1 + r.number % 7 : 1 + 2 * (r.number % 2);
    logic [63:0]      target;
    string            klass;
    string            suffix = size == 3 ? ".d" : ".w";
    int               cause;
    logic [63:0]      paddr;
    r.size = size;
    case (kind)
      MIS_LR, MIS_SC:     target = line + 64'h40 + 64'(8 * (r.number % 4)) + 64'(offset);
      MIS_AMO:            target = line + 64'h20 + 64'(offset);
      DEV_LR, DEV_SC, DEV_AMO: target = DEVICE_AREA + 64'(64 * r.number) + 64'(8 * (r.number % 8));
      PAGE_LR, PAGE_AMO:  target = wd_tb_ptw::FAULT_VA + 64'(64 * r.number);
      default:            target = word + 64'(offset);
    endcase
    klass = kind inside {MIS_LR, DEV_LR, PAGE_LR} ? "lr" : kind inside {MIS_AMO, DEV_AMO, PAGE_AMO} ?
            "amo" : "sc";
    void'(wd_tb_ptw::translate(word, paddr));
    r.lock_line = paddr[43:6];

    top.pause(gen);
    void'(gen.load_address(20, word));
    void'(gen.load_address(21, target));
    void'(gen.addi(25, 0, 300 + r.number));
    r.lr = gen.lr(22, 20, size);
    // The reference model gives the cause, in program order after the LR
    cause = gen.atomics.address_fault(klass, kind inside {MIS_LR, MIS_SC, MIS_AMO, MIS_SC_SAME} ?
                                      wd_model_atomic::FAULT_MISALIGNED :
                                      kind inside {DEV_LR, DEV_SC, DEV_AMO} ?
                                      wd_model_atomic::FAULT_ACCESS : wd_model_atomic::FAULT_PAGE);
    r.fault = top.atomic_fault(gen, klass, klass == "amo" ? {"amoadd", suffix} : {klass, suffix}, 23, 21,
                               klass == "lr" ? 0 : 25, size, cause);
    r.sc = gen.sc(24, 20, 25, size);
    own(r, r.lr);
    own(r, r.fault);
    own(r, r.sc);

    // The loads after the SC take their base from its result, so that no
    // load of the reserved line misses ahead of the LR
    void'(gen.alu("add", 28, 20, 24));
    void'(gen.load(26, 28, 0, size));
    if (kind == MIS_AMO) begin
      void'(gen.alu("add", 28, 21, 24));
      void'(gen.load(27, 28, -longint'(offset)));
      void'(gen.load(27, 28, 8 - longint'(offset)));
    end
    void'(gen.alu("add", 27, 26, 22));
  endfunction

  // The LR performs after its start grant and after the last grant of its
  // line before its completion. A request for the line after the LR has
  // completed means that the SC did not find it in the data cache.
  function void watch_fault(wd_tb_order_round r);
    longint      cycle = top.cycle;
    wd_l2_req_t  req = top.vif.lsu_l2_req;
    wd_l2_rsp_t  rsp = top.vif.l2_lsu_rsp;
    wd_st_done_t done = top.vif.lsu_core_st_done;
    wd_tb_uop    lr = latest.exists(r.lr) ? latest[r.lr] : null;
    wd_tb_uop    sc = latest.exists(r.sc) ? latest[r.sc] : null;
    if (req.valid && top.vif.l2_lsu_req_ready && req.op inside {L2_GETS, L2_GETM} &&
        req.addr[43:6] == r.lock_line) begin
      if (r.lr_grant >= 0 && r.lr_done < 0) r.lock_id = int'(req.id);
      if (r.lr_done >= 0 && r.sc_done < 0 && r.refetch < 0) r.refetch = cycle;
    end
    if (r.lr_grant >= 0 && r.lr_done < 0 && rsp.valid && top.vif.lsu_l2_rsp_ready && rsp.last &&
        int'(rsp.id) == r.lock_id && rsp.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M})
      r.lr_fill = cycle;
    if (lr != null && done.valid && int'(done.rob_tag) == int'(lr.dec.rob_tag) && r.lr_grant >= 0 &&
        r.lr_done < 0)
      r.lr_done = cycle;
    if (sc != null && done.valid && int'(done.rob_tag) == int'(sc.dec.rob_tag) && r.sc_grant >= 0 &&
        r.sc_done < 0)
      r.sc_done = cycle;
  endfunction

  task test_fault_reservation();
    wd_tb_gen gen = new("spec_fault_reservation");
    top.watchdog = 200000;
    gen.setup();
    for (logic [63:0] page = FAULT_AREA; page < FAULT_AREA + 64'h4000; page += 4096)
      top.seed_page(gen, page);
    for (int i = 0; i < 64; i++)
      top.seed_word(gen, DEVICE_AREA + 64'(8 * i), {32'($urandom()), 32'($urandom())});
    for (int pass = 0; pass < 2; pass++)
      for (int kind = 0; kind < FAULT_KINDS; kind++) fault_round(gen, kind, pass == 0 ? 3 : 2);
    top.pause(gen);
    void'(gen.addi(16, 16, 1));

    start(gen);
    run_trace(100000);

    foreach (rounds[i]) judge_fault(rounds[i]);
    report();
    top.expect_at_least("rounds within conditions 1 and 2 of section 7.1",
                        hit_count("SC within the constrained conditions"), rounds.size());
    top.expect_at_least("exceptions checked at commit", top.core.exceptions_checked, rounds.size());
    if (nc_requests != 0)
      log.error("reservation", $sformatf("%0d non-cacheable requests, where only faulting device atomics were decoded",
                                         nc_requests));
    top.finish_counters();
  endtask

  // The SC's success itself is checked by the core model against the
  // reference model's reservation
  function void judge_fault(wd_tb_order_round r);
    string    what = $sformatf("round %0d (%s, size %0d)", r.number, kind_names[r.kind], 1 << r.size);
    wd_tb_uop sc = latest.exists(r.sc) ? latest[r.sc] : null;
    longint   performed = r.lr_fill > r.lr_grant ? r.lr_fill : r.lr_grant;
    if (sc == null || !sc.committed || r.lr_grant < 0 || r.lr_done < 0 || r.sc_grant < 0 || r.sc_done < 0) begin
      log.error("test", $sformatf("%s: LR granted %0d, completed %0d, SC granted %0d, completed %0d%s", what,
                                  r.lr_grant, r.lr_done, r.sc_grant, r.sc_done,
                                  sc != null && sc.committed ? "" : ", not committed"));
      return;
    end
    if (top.core.verbose)
      log.info("reservation", $sformatf("%s: LR grant %0d, fill %0d, done %0d, SC grant %0d, done %0d, refetch %0d",
                                        what, r.lr_grant, r.lr_fill, r.lr_done, r.sc_grant, r.sc_done,
                                        r.refetch));
    // The LR performs no earlier than this, so this bounds condition 1
    if (r.sc_grant - performed > LRSC_HOLD - 1)
      log.error("stimulus", $sformatf("%s: SC granted %0d cycles after the LR's grant or fill, beyond condition 1",
                                      what, r.sc_grant - performed));
    else if (r.refetch >= 0)
      log.error("reservation", $sformatf("%s: the reserved line was requested again in %0d, before the SC completed",
                                         what, r.refetch));
    else if (r.sc_done - r.sc_grant > ATOMIC_HOLD)
      log.error("reservation", $sformatf("%s: SC that hits completed %0d cycles after its start grant",
                                         what, r.sc_done - r.sc_grant));
    else hit("SC within the constrained conditions");
    hit($sformatf("SC granted %0d to %0d cycles after the LR's grant or fill",
                  (r.sc_grant - performed) / 10 * 10, (r.sc_grant - performed) / 10 * 10 + 9));
  endfunction

  // ==========================================================================
  // Younger load after an AMO or LR
  // ==========================================================================

  // Message passing through a lock word. An AMO or LR waits for its start
  // behind a slow uop while a younger load reads a data word this L1 holds.
  // The second agent then writes the data word and, after that write, the
  // lock word, each through an invalidation where this L1 holds the line.
  // The atomic fetches the lock line afterwards and returns the new lock
  // word, so the younger load must commit the new data word (Interface
  // Specification, section 6.1). Rounds set aq or leave it clear, with the
  // lock line held or absent before the round.
  function void acquire_round(wd_tb_gen gen, int number);
    wd_tb_order_round r = new_round(number % 2);
    logic [63:0]      lock_va = ACQUIRE_AREA + 64'(128 * number);
    logic [63:0]      data_va = ACQUIRE_AREA + 64'h1000 + 64'(128 * number) + 64'(8 * (number % 8));
    logic [63:0]      paddr;
    r.warm = (number / 2) % 2 == 1;
    r.aq = (number / 4) % 2 == 0;
    r.size = 3;
    void'(wd_tb_ptw::translate(lock_va, paddr));
    r.lock_line = paddr[43:6];
    r.lock_word = paddr[43:0];
    r.lock_new = 64'h100 + 64'(number);
    void'(wd_tb_ptw::translate(data_va, paddr));
    r.data_line = paddr[43:6];
    r.data_word = paddr[43:0];
    r.data_old = gen.memory.read_word(data_va);
    r.data_new = ~r.data_old ^ 64'(number);

    // Lines resident before the round, read into dead registers
    top.pause(gen);
    void'(gen.load_address(20, lock_va));
    void'(gen.load_address(21, data_va));
    void'(gen.addi(25, 0, 1));
    void'(gen.load(16, 21, 0));
    if (r.warm) void'(gen.load(16, 20, 8));
    void'(gen.addi(16, 0, 0));
    top.pause(gen);

    void'(top.hold_commit(gen, 90));
    if (r.kind == 1) r.atomic = gen.lr(24, 20);
    else r.atomic = gen.amo("amoswap", 24, 20, 25);
    gen.trace.ordering[r.atomic] = r.aq ? 2'b10 : 2'b00;
    r.younger = gen.load(17, 21, 0);
    void'(gen.addi(17, 0, 0));
    void'(gen.addi(24, 0, 0));
    own(r, r.atomic);
    own(r, r.younger);
    judge.by_atomic[r.atomic] = r;
  endfunction

  function void watch_acquire(wd_tb_order_round r);
    longint      cycle = top.cycle;
    wd_l2_req_t  req = top.vif.lsu_l2_req;
    wd_l2_rsp_t  rsp = top.vif.l2_lsu_rsp;
    wd_l2_srsp_t srsp = top.vif.lsu_l2_srsp;
    wd_tb_uop    first = r.first_younger;

    // The younger load's first result, then the second agent's writes
    if (first != null && first.result_seen && r.younger_result < 0) begin
      r.younger_result = first.result_cycle;
      r.younger_value = first.value;
    end
    if (r.younger_result >= 0 && !r.data_snooped && top.l2.snoopable(r.data_line)) begin
      top.l2.inject_snoop(r.data_line, SNP_INV, 0);
      r.data_snooped = 1;
    end
    if (srsp.valid && srsp.op inside {SRSP_ACK, SRSP_ACK_DATA}) begin
      if (srsp.line == r.data_line && r.data_snooped && r.data_offered < 0) r.data_offered = cycle;
      if (srsp.line == r.lock_line && r.lock_snooped && r.lock_offered < 0) r.lock_offered = cycle;
    end
    if (srsp.valid && top.vif.l2_lsu_srsp_ready && srsp.last && srsp.op inside {SRSP_ACK, SRSP_ACK_DATA}) begin
      if (srsp.line == r.data_line && r.data_offered >= 0 && r.data_written < 0) begin
        top.l2.memory.agent_write(64'(r.data_word), r.data_new, cycle, r.data_offered);
        r.data_written = cycle;
        if (r.warm && top.l2.snoopable(r.lock_line)) begin
          top.l2.inject_snoop(r.lock_line, SNP_INV, 0);
          r.lock_snooped = 1;
        end
      end else if (srsp.line == r.lock_line && r.lock_offered >= 0 && r.lock_written < 0) begin
        top.l2.memory.agent_write(64'(r.lock_word), r.lock_new, cycle, r.lock_offered);
        r.lock_written = cycle;
      end
    end
    // A lock line this L1 does not hold is written at once
    if (r.data_written >= 0 && !r.lock_snooped && r.lock_written < 0) begin
      top.l2.memory.agent_write(64'(r.lock_word), r.lock_new, cycle, -1);
      r.lock_written = cycle;
    end

    // The atomic's fetch of the lock line after the lock write, and the
    // lock word in its grant
    if (r.lock_written >= 0 && r.lock_request < 0 && req.valid && top.vif.l2_lsu_req_ready &&
        req.op inside {L2_GETS, L2_GETM} && req.addr[43:6] == r.lock_line) begin
      r.lock_request = cycle;
      r.lock_id = int'(req.id);
    end
    if (r.lock_request >= 0 && rsp.valid && top.vif.lsu_l2_rsp_ready && int'(rsp.id) == r.lock_id &&
        rsp.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M} && !rsp.error &&
        rsp.beat == r.lock_word[5]) begin
      r.lock_seen = rsp.data[64*r.lock_word[4:3]+:64];
      r.lock_seen_valid = 1;
    end
  endfunction

  task test_acquire();
    wd_tb_gen gen = new("spec_amo_acquire");
    int       count = 16;
    int       reached = 0;
    top.watchdog = 200000;
    judge = new(log);
    gen.setup();
    for (logic [63:0] page = ACQUIRE_AREA; page < ACQUIRE_AREA + 64'h2000; page += 4096)
      top.seed_page(gen, page);
    for (int number = 0; number < count; number++) acquire_round(gen, number);
    top.pause(gen);
    void'(gen.addi(16, 16, 1));

    start(gen);
    top.core.judge = judge;
    top.core.strict_replay = 1;
    top.l2.srsp_ready_pct = 100;
    run_trace(100000);

    foreach (rounds[i]) if (judge_acquire(rounds[i])) reached++;
    report();
    $display("MEASURE spec_amo_acquire_rounds %0d of %0d with the younger load performed before the atomic's start",
             reached, count);
    top.expect_at_least("rounds with the younger load performed on the old data before the atomic's start",
                        reached, count * 3 / 4);
    top.expect_at_least("loads checked against second-agent writes", top.core.agent_loads, count);
    top.finish_counters();
  endtask

  // Returns 1 when the younger load performed on the old data before the
  // atomic's start grant
  function bit judge_acquire(wd_tb_order_round r);
    string    what = $sformatf("round %0d (%s, lock line %s, aq %0d)", r.number, r.kind == 1 ? "LR" : "AMO",
                               r.warm ? "held" : "absent", r.aq);
    wd_tb_uop last = latest.exists(r.younger) ? latest[r.younger] : null;
    bit       early;
    if (top.core.verbose)
      log.info("acquire", $sformatf("%s: younger result %0d, data written %0d, lock written %0d, atomic granted %0d, lock fetched %0d, atomic done %0d",
                                    what, r.younger_result, r.data_written, r.lock_written,
                                    r.atomic_grant, r.lock_request, r.atomic_done));
    if (r.first_atomic == null || r.first_atomic.dec.aq != r.aq || r.first_atomic.dec.rl) begin
      log.error("test", $sformatf("%s: atomic not decoded with aq %0d", what, r.aq));
      return 0;
    end
    if (r.younger_result < 0 || r.data_written < 0 || r.lock_written < 0 || r.atomic_grant < 0 ||
        r.atomic_done < 0) begin
      log.error("test", $sformatf("%s: younger result %0d, data written %0d, lock written %0d, atomic granted %0d, done %0d",
                                  what, r.younger_result, r.data_written, r.lock_written,
                                  r.atomic_grant, r.atomic_done));
      return 0;
    end
    if (r.lock_written >= r.atomic_grant)
      log.error("stimulus", $sformatf("%s: lock written in %0d, after the atomic's start grant in %0d", what,
                                      r.lock_written, r.atomic_grant));
    if (last == null || !last.committed) begin
      log.error("acquire", $sformatf("%s: the younger load never committed", what));
      return 0;
    end
    if (r.atomic_value == wd_model_atomic::extend(r.lock_new, r.size, 1) && last.value !== r.data_new)
      log.error("acquire", $sformatf("%s: the atomic returned the lock word written after the data word, and the younger load committed %h, not the new data %h (old %h)",
                                     what, last.value, r.data_new, r.data_old));
    early = r.younger_result < r.atomic_grant && r.younger_value === r.data_old;
    if (early && last == r.first_younger)
      log.error("acquire", $sformatf("%s: the younger load read the old data before the atomic and committed without a replay",
                                     what));
    hit(early ? "younger load performed on the old data, then replayed" : "younger load not performed early");
    return early;
  endfunction

  // ==========================================================================
  // Destination of a satp write
  // ==========================================================================

  // A satp write with a destination (csrrw rd, satp) leaves rd PENDING on
  // its own tag (Interface Specification, section 4.1). rd is KNOWN before
  // it, an addi of rd in the same group or the next one must not be
  // eliminated, and an addi of rd decoded after the core's writeback of
  // the old satp must be eliminated with that value plus its immediate. A
  // slow uop keeps the satp write from the head meanwhile. The reference
  // model checks each elimination at T2. Rounds use x10, tracked only in
  // builds that track all registers, and s0, tracked in every build.
  function void tlbsys_round(wd_tb_gen gen, int number);
    wd_tb_order_round r = new_round(0);
    logic [63:0]      saved_s0 = gen.regs[8];
    int               first;
    int               entry;
    r.rd = number % 2 == 0 ? 10 : 8;
    r.in_group = (number / 2) % 2 == 1;

    top.pause(gen);
    entry = top.hold_commit(gen, 70);
    gen.trace.group_length[entry] = 1;
    first = gen.addi(r.rd, 0, 100 + number);
    r.tlbsys = gen.emit("system", "csrw.satp", r.rd, 0, 0, 0, 3, 1, SATP_VALUE, SATP_VALUE);
    r.near = gen.addi(12, r.rd, 8);
    if (r.in_group) gen.trace.group_length[first] = 3;
    else begin
      gen.trace.group_length[first] = 1;
      gen.trace.group_length[r.tlbsys] = 1;
      gen.trace.group_length[r.near] = 1;
    end
    for (int i = 0; i < 12; i++) begin
      entry = gen.addi(13, 13, 1);
      gen.trace.group_length[entry] = 1;
    end
    r.far = r.rd == 8 ? gen.addi(8, 8, 16) : gen.addi(14, 10, 16);
    gen.trace.group_length[r.far] = 1;
    own(r, r.tlbsys);
    own(r, r.near);
    own(r, r.far);
    if (r.rd == 8) begin
      top.pause(gen);
      void'(gen.load_address(8, saved_s0));
    end
  endfunction

  task test_tlbsys_rd();
    wd_tb_gen gen = new("spec_tlbsys_rd");
    int       count = 8;
    int       due = 0;
    top.watchdog = 100000;
    gen.setup();
    void'(gen.addi(13, 0, 0));
    for (int number = 0; number < count; number++) tlbsys_round(gen, number);
    top.pause(gen);
    void'(gen.addi(16, 16, 1));

    start(gen);
    top.core.tlbsys_in_group = 1;
    run_trace(100000);

    foreach (rounds[i]) begin
      wd_tb_order_round r = rounds[i];
      string            what = $sformatf("round %0d (x%0d, %s)", r.number, r.rd,
                                         r.in_group ? "one group" : "own groups");
      wd_tb_uop         tlbsys = first_of(r.tlbsys);
      wd_tb_uop         near = first_of(r.near);
      wd_tb_uop         far = first_of(r.far);
      bit               tracked = r.rd == 8 || top.track_all;
      if (tlbsys == null || near == null || far == null) begin
        log.error("test", $sformatf("%s: satp write, near or far addi not decoded", what));
        continue;
      end
      if (!tlbsys.wb_sent || far.d_cycle < 0 || tlbsys.d_cycle < 0) begin
        log.error("test", $sformatf("%s: no writeback of the satp write", what));
        continue;
      end
      if (near.eliminated)
        log.error("tlbsys", $sformatf("%s: addi after the satp write eliminated with %h, rd is PENDING on it",
                                      what, near.elim_value));
      if (tracked) begin
        due++;
        if (far.d_cycle + 2 < tlbsys.exec_cycle + 1)
          log.error("stimulus", $sformatf("%s: far addi in T2 at %0d, the learn is applied in %0d", what,
                                          far.d_cycle + 2, tlbsys.exec_cycle + 1));
        else if (!far.eliminated)
          log.error("tlbsys", $sformatf("%s: addi decoded after the writeback of the old satp not eliminated",
                                        what));
        else if (far.elim_value !== SATP_VALUE + 64'd16)
          log.error("tlbsys", $sformatf("%s: addi eliminated with %h, old satp plus 16 is %h", what,
                                        far.elim_value, SATP_VALUE + 64'd16));
        else hit("addi of rd eliminated with the learned old satp");
      end
      if (!near.eliminated) hit("addi of rd not eliminated before the writeback");
    end
    report();
    top.expect_at_least("rounds with the learned value checked", hit_count("addi of rd eliminated with the learned old satp"),
                        due);
    top.expect_at_least("rounds with the PENDING rule checked", hit_count("addi of rd not eliminated before the writeback"),
                        count);
    top.finish_counters();
  endtask

  function wd_tb_uop first_of(int index);
    return firsts.exists(index) ? firsts[index] : null;
  endfunction

endclass
