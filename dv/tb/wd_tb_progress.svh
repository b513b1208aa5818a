// ============================================================================
// wd_tb_progress.svh  Fill, store and hold progress under snoops
// ============================================================================

// One access of a progress test and what the ports showed of it
class wd_tb_progress_round;

  int          number;
  int          kind;
  logic [37:0] line;
  logic [43:0] store_pa;
  logic [63:0] store_value;
  int          marker = -1;
  int          store = -1;
  int          fence = -1;
  int          loads[$];
  wd_tb_uop    load_uops[$];
  wd_tb_uop    fence_uop;

  // Port events of the round's line
  bit          active;
  int          requests;
  int          getm;
  int          grants;
  int          grants_m;
  int          request_id = -1;
  longint      grant_end = -1;
  longint      first_ack = -1;
  longint      first_m_ack = -1;
  longint      ack_offered = -1;
  longint      m_snoop_accepted = -1;
  longint      stopped = -1;
  int          snoops_offered;
  int          snoops_accepted;
  longint      answer_seen = -1;
  bit          answer_checked;
  bit          answer_data;

endclass

class wd_tb_progress;

  localparam logic [63:0] FLOOD_AREA = wd_tb_ptw::RAM_VA + 64'h0007_8000;
  localparam logic [63:0] STORE_AREA = wd_tb_ptw::RAM_VA + 64'h0007_a000;
  localparam logic [63:0] CHAIN_AREA = wd_tb_ptw::RAM_VA + 64'h0007_c000;
  localparam logic [63:0] CHAIN_LOCK = wd_tb_ptw::RAM_VA + 64'h0007_bf40;

  // Fill under a snoop stream. Data-cache rounds first, then sp-based
  // rounds, which use the stack cache where it is built.
  localparam int FLOOD_DATA_ROUNDS  = 6;
  localparam int FLOOD_STACK_ROUNDS = 4;
  localparam int FLOOD_LEAD         = 40;
  // A lone line waiting for the data-cache port installs within 48 cycles
  // of its last grant beat whatever snoops arrive, and its acknowledgement
  // is offered in the next cycle (Interface Specification, section 7). A
  // lone stack-cache fill starts by the 22nd cycle and installs within a
  // few cycles, inside the same bound.
  localparam int FILL_ACK_BOUND     = 49;
  // The load is woken at the install and completes a few cycles later. This
  // margin is the testbench's, not a bound of the specification.
  localparam int FILL_RESULT_BOUND  = 64;
  // The stream stops this long after the grant, so that a starved load
  // still completes and the later rounds run
  localparam int FLOOD_LIMIT        = 1500;

  // Store to a line snooped right after each grant acknowledgement
  localparam int STORE_FENCE = 0;
  localparam int STORE_LOADS = 1;
  localparam int STORE_ROUNDS       = 16;
  // Cycles from the first acknowledgement of a grant in M to the fence's
  // completion, and from the later of the line's first acknowledgement and
  // a load's issue to its result
  localparam int STORE_BOUND        = 200;
  // The snoop offered after the first acknowledgement in M waits for the
  // store install hold, at most LOAD_HOLD + 1 (17) cycles in a row from its
  // offer (section 7.1). The margin covers the other conditions of snoop
  // ready.
  localparam int STORE_SNOOP_WAIT   = 17;
  localparam int STORE_SNOOP_MARGIN = 8;
  localparam int STORE_MAX_GRANTS   = 16;
  localparam int STORE_LIMIT        = 1500;

  // Run of LRs of one line, each behind a store to a fresh line
  // Each store takes a fresh line of the four-page store area
  localparam int CHAIN_LRS          = 240;
  localparam int CHAIN_QUIET        = 120;
  localparam int CHAIN_SNOOP_GAP    = 40;
  // A snoop waits for the holds of the shared register for at most 128
  // cycles in a row (Interface Specification, section 7.1). The margin
  // covers the other conditions of snoop ready, which in this test come
  // from the store fills only.
  localparam int CHAIN_HOLD_WAIT    = 128;
  localparam int CHAIN_MARGIN       = 8;

  wd_tb_system          top;
  wd_tb_log             log;
  string                name;
  wd_tb_progress_round  rounds[$];
  wd_tb_progress_round  by_entry[int];
  bit                   flood_on;
  int                   flood_rounds;

  // Run of LRs
  bit                   chain_lr[int];
  logic [37:0]          chain_line;
  int                   chain_lrs_done;
  int                   chain_snoops;
  int                   chain_accepted;
  longint               chain_offered = -1;
  longint               chain_next = -1;
  int                   chain_worst = -1;

  function new(wd_tb_tests env);
    void'($cast(top, env));
    log = env.log;
  endfunction

  task run(string test);
    name = test;
    case (test)
      "fill_snoop_flood":      test_fill_snoop_flood();
      "store_snoop_after_ack": test_store_snoop_after_ack();
      "lr_run_hold":           test_lr_run_hold();
      default:                 log.error("test", $sformatf("no test named %s", test));
    endcase
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function wd_tb_progress_round new_round(int kind, logic [63:0] vaddr);
    wd_tb_progress_round r = new();
    r.number = rounds.size();
    r.kind = kind;
    r.line = wd_tb_directed::line_of(vaddr);
    rounds.push_back(r);
    return r;
  endfunction

  function void own(wd_tb_progress_round r, int entry);
    by_entry[entry] = r;
  endfunction

  function wd_tb_progress_round round_of_line(logic [37:0] line);
    foreach (rounds[i]) if (rounds[i].line == line) return rounds[i];
    return null;
  endfunction

  task start(wd_tb_gen gen);
    top.start_block();
    top.busy_system(0);
    top.load_program(gen.trace);
    top.core.issue_delay_pct = 0;
    top.l2.write_pct = 0;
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
    flood_on = 0;
    top.l2.flood_pct = 0;
    repeat (50) begin
      top.step();
      watch();
    end
  endtask

  // ==========================================================================
  // Per-cycle monitor
  // ==========================================================================

  function void watch();
    longint      cycle = top.cycle;
    wd_l2_req_t  req = top.vif.lsu_l2_req;
    wd_l2_rsp_t  rsp = top.vif.l2_lsu_rsp;
    wd_l2_ack_t  ack = top.vif.lsu_l2_ack;
    wd_l2_snp_t  snp = top.vif.l2_lsu_snp;
    wd_l2_srsp_t srsp = top.vif.lsu_l2_srsp;

    // Decodes of the rounds' uops
    if (top.core.by_cycle.exists(cycle))
      foreach (top.core.by_cycle[cycle][i]) begin
        wd_tb_uop            uop = top.core.by_cycle[cycle][i];
        wd_tb_progress_round r;
        if (uop.wrong_path) continue;
        if (!by_entry.exists(uop.index)) continue;
        r = by_entry[uop.index];
        if (uop.index == r.marker) begin
          r.active = 1;
          if (name == "fill_snoop_flood") flood(1);
        end
        if (uop.index == r.store) r.active = 1;
        if (uop.index == r.fence) r.fence_uop = uop;
        foreach (r.loads[k]) if (r.loads[k] == uop.index) r.load_uops.push_back(uop);
      end

    // Requests, grants and acknowledgements of the rounds' lines
    if (req.valid && top.vif.l2_lsu_req_ready && req.op inside {L2_GETS, L2_GETM}) begin
      wd_tb_progress_round r = round_of_line(req.addr[43:6]);
      if (r != null) begin
        r.requests++;
        if (req.op == L2_GETM) r.getm++;
        r.request_id = int'(req.id);
        // Another writer's GetM is queued at the L2, so its snoop of the
        // line waits behind this grant and is offered in the cycle after
        // the grant acknowledgement
        if (name == "store_snoop_after_ack" && r.active && !top.l2.snoop_pending(r.line)) begin
          top.l2.inject_snoop(r.line, r.number % 2 == 0 ? SNP_INV : SNP_DOWN, 0);
          r.snoops_offered++;
        end
      end
    end
    if (rsp.valid && top.vif.lsu_l2_rsp_ready && rsp.last && !rsp.error &&
        rsp.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M})
      foreach (rounds[i])
        if (rounds[i].request_id == int'(rsp.id) && rounds[i].requests > rounds[i].grants) begin
          rounds[i].grants++;
          if (rsp.op == RSP_GRANT_M) rounds[i].grants_m++;
          if (rounds[i].grant_end < 0) rounds[i].grant_end = cycle;
        end
    if (ack.valid)
      foreach (rounds[i])
        if (rounds[i].request_id == int'(ack.id) && rounds[i].grants > 0 && rounds[i].ack_offered < 0)
          rounds[i].ack_offered = cycle;
    if (ack.valid && top.vif.l2_lsu_ack_ready)
      foreach (rounds[i])
        if (rounds[i].request_id == int'(ack.id) && rounds[i].grants > 0) begin
          if (rounds[i].first_ack < 0) rounds[i].first_ack = cycle;
          if (rounds[i].first_m_ack < 0 && rounds[i].grants_m > 0) rounds[i].first_m_ack = cycle;
        end

    // Snoops of the rounds' lines, and the first answer after a grant in M
    if (snp.valid && top.vif.lsu_l2_snp_ready) begin
      wd_tb_progress_round r = round_of_line(snp.line);
      if (r != null) begin
        r.snoops_accepted++;
        if (r.first_m_ack >= 0 && r.m_snoop_accepted < 0) r.m_snoop_accepted = cycle;
      end
    end
    foreach (rounds[i])
      if (rounds[i].answer_seen >= 0 && !rounds[i].answer_checked) check_answer(rounds[i]);
    if (srsp.valid && top.vif.l2_lsu_srsp_ready && srsp.last && srsp.op inside {SRSP_ACK, SRSP_ACK_DATA}) begin
      wd_tb_progress_round r = round_of_line(srsp.line);
      if (r != null && r.kind == STORE_FENCE && r.first_m_ack >= 0 && r.answer_seen < 0) begin
        r.answer_seen = cycle;
        r.answer_data = srsp.op == SRSP_ACK_DATA;
      end
    end

    if (name == "fill_snoop_flood") watch_flood();
    if (name == "store_snoop_after_ack") watch_store();
    if (name == "lr_run_hold") watch_chain();
  endfunction

  function void flood(bit on);
    flood_on = on;
    top.l2.flood_pct = on ? 100 : 0;
  endfunction

  // ==========================================================================
  // A stream of snoops against a fill
  // ==========================================================================

  // The stream stops once the round's load has its result, or FLOOD_LIMIT
  // cycles after its grant
  function void watch_flood();
    foreach (rounds[i]) begin
      wd_tb_progress_round r = rounds[i];
      bit                  finished;
      if (!r.active || r.stopped >= 0) continue;
      finished = r.load_uops.size() > 0 && r.load_uops[0].result_seen;
      if (finished || r.grant_end >= 0 && top.cycle > r.grant_end + FLOOD_LIMIT) begin
        r.stopped = top.cycle;
        flood(0);
      end
    end
  endfunction

  // x20 points at the round's line, reached through a copy that writes
  // back FLOOD_LEAD cycles after the marker's decode, so the stream is
  // running when the load misses. The sp-based rounds make sp late the
  // same way.
  function void flood_round(wd_tb_gen gen, bit stack_side, int k);
    wd_tb_progress_round r;
    logic [63:0]         vaddr;
    int                  entry;
    int                  offset = 8 * (k % 8);
    if (stack_side) vaddr = gen.regs[2] - 64'h100 - 64'(64 * k) + 64'(offset);
    else vaddr = FLOOD_AREA + 64'(64 * (2 * k + 1)) + 64'(offset);
    r = new_round(stack_side ? 1 : 0, vaddr);
    top.pause(gen);
    if (stack_side) begin
      entry = top.slow_copy(gen, 2, 2, FLOOD_LEAD);
      r.marker = entry;
      own(r, entry);
      entry = gen.load(16, 2, -64'sh100 - 64 * k + offset);
    end else begin
      void'(gen.load_address(21, FLOOD_AREA + 64'(64 * (2 * k + 1))));
      entry = top.slow_copy(gen, 20, 21, FLOOD_LEAD);
      r.marker = entry;
      own(r, entry);
      entry = gen.load(16, 20, offset);
    end
    r.loads.push_back(entry);
    own(r, entry);
    void'(gen.alu("add", 17, 16, 16));
  endfunction

  // An L2 offers invalidations and downgrades of lines this L1 never held,
  // each as soon as the one before is accepted, and one load then misses.
  // Its line must reach the load within FILL_RESULT_BOUND cycles of the
  // grant's last beat, and every snoop must be answered within 8 cycles of
  // its acceptance (the L2 model's check). The grant acknowledgement must be
  // offered within FILL_ACK_BOUND cycles of the last grant beat.
  task test_fill_snoop_flood();
    wd_tb_gen gen = new("fill_snoop_flood");
    int       worst = -1;
    int       worst_ack = -1;
    int       completed = 0;
    int       accepted_before;
    top.watchdog = 200000;
    gen.setup();
    top.seed_page(gen, FLOOD_AREA);
    // Translations and a stack line first, with no snoops
    void'(gen.load_address(20, FLOOD_AREA));
    void'(gen.load(16, 20, 0));
    void'(gen.load(16, 2, -8));
    for (int k = 0; k < FLOOD_DATA_ROUNDS; k++) flood_round(gen, 0, k);
    for (int k = 0; k < FLOOD_STACK_ROUNDS; k++) flood_round(gen, 1, k);
    top.pause(gen);

    start(gen);
    top.l2.srsp_ready_pct = 100;
    top.l2.snoop_pct = 0;
    accepted_before = top.l2.snoops_answered;
    run_trace(100000);

    foreach (rounds[i]) begin
      wd_tb_progress_round r = rounds[i];
      wd_tb_uop            load = r.load_uops.size() > 0 ? r.load_uops[0] : null;
      string               side = "data";
      string               what;
      int                  wait_cycles;
      int                  ack_cycles;
      if (r.kind == 1) side = "stack";
      what = $sformatf("round %0d (%s line %h)", r.number, side, r.line);
      if (load == null || !load.result_seen || r.grant_end < 0 || r.ack_offered < 0) begin
        log.error("flood", $sformatf("%s: load result %0d, grant ended %0d, acknowledgement offered %0d", what,
                                     load != null && load.result_seen ? load.result_cycle : -1, r.grant_end,
                                     r.ack_offered));
        continue;
      end
      wait_cycles = int'(load.result_cycle - r.grant_end);
      ack_cycles = int'(r.ack_offered - r.grant_end);
      $display("measure: %s: GetS or GetM %0d, grant ended %0d, acknowledgement offered %0d (%0d cycles), result %0d (%0d cycles), stream stopped %0d",
               what, r.requests, r.grant_end, r.ack_offered, ack_cycles, load.result_cycle, wait_cycles,
               r.stopped);
      if (wait_cycles > worst) worst = wait_cycles;
      if (ack_cycles > worst_ack) worst_ack = ack_cycles;
      if (ack_cycles > FILL_ACK_BOUND)
        log.error("flood", $sformatf("%s: grant acknowledgement offered %0d cycles after the last grant beat, bound %0d, under a snoop stream",
                                     what, ack_cycles, FILL_ACK_BOUND));
      if (wait_cycles > FILL_RESULT_BOUND)
        log.error("flood", $sformatf("%s: load result %0d cycles after the last grant beat, bound %0d, under a snoop stream",
                                     what, wait_cycles, FILL_RESULT_BOUND));
      if (ack_cycles <= FILL_ACK_BOUND && wait_cycles <= FILL_RESULT_BOUND) completed++;
    end
    top.measure("fill_snoop_flood_ack_wait_max", $sformatf("%0d", worst_ack));
    top.measure("fill_snoop_flood_result_wait_max", $sformatf("%0d", worst));
    top.measure("fill_snoop_flood_snoop_answer_max", $sformatf("%0d", top.l2.worst_snoop));
    $display("measure: %0d flood snoops offered, %0d snoops answered", top.l2.flood_snoops,
             top.l2.snoops_answered - accepted_before);
    top.expect_at_least("rounds whose load completed within the bound", completed, rounds.size());
    // About one snoop every three cycles while a round waits
    top.expect_at_least("flood snoops answered", top.l2.snoops_answered - accepted_before, 20 * rounds.size());
    top.expect_at_least("uops committed", top.core.committed, gen.trace.insns.size());
    top.finish_counters();
  endtask

  // ==========================================================================
  // A snoop after every grant acknowledgement of a committed store's line
  // ==========================================================================

  // A round stops drawing snoops once its fence or its loads complete, or
  // after STORE_MAX_GRANTS grants or STORE_LIMIT cycles
  function void watch_store();
    foreach (rounds[i]) begin
      wd_tb_progress_round r = rounds[i];
      bit                  finished = 1;
      if (!r.active || r.stopped >= 0) continue;
      if (r.kind == STORE_FENCE) finished = r.fence_uop != null && r.fence_uop.done;
      else begin
        if (r.load_uops.size() < r.loads.size()) finished = 0;
        foreach (r.load_uops[k]) if (!r.load_uops[k].result_seen) finished = 0;
      end
      if (finished || r.grants >= STORE_MAX_GRANTS ||
          r.grant_end >= 0 && top.cycle > r.grant_end + STORE_LIMIT) begin
        r.stopped = top.cycle;
        r.active = 0;
      end
    end
  endfunction

  // The first snoop answered after the store's line was granted in M must
  // carry the store, because the store is written on that grant
  function void check_answer(wd_tb_progress_round r);
    logic [63:0] held = top.l2.memory.read_word({20'h0, r.store_pa[43:3], 3'b000});
    r.answer_checked = 1;
    if (!r.answer_data)
      log.error("store", $sformatf("round %0d: first snoop of line %h after its grant in M answered without data",
                                   r.number, r.line));
    else if (held !== r.store_value)
      log.error("store", $sformatf("round %0d: first snoop answer of line %h after its grant in M holds %h at %h, the store wrote %h",
                                   r.number, r.line, held, r.store_pa, r.store_value));
  endfunction

  // x20 points at the round's line. The store is followed by a fence, or by
  // three loads of other doublewords of the line whose base writes back
  // 8 to 32 cycles late, so that they issue after the store has committed.
  function void store_round(wd_tb_gen gen, int k);
    wd_tb_progress_round r;
    logic [63:0]         line_va = STORE_AREA + 64'(64 * (k + 1));
    logic [63:0]         paddr;
    int                  word = k % 8;
    int                  entry;
    r = new_round(k < STORE_ROUNDS / 2 ? STORE_FENCE : STORE_LOADS, line_va);
    void'(wd_tb_ptw::translate(line_va + 64'(8 * word), paddr));
    r.store_pa = paddr[43:0];
    top.pause(gen);
    void'(gen.load_address(20, line_va));
    void'(gen.lui(21, $urandom()));
    void'(gen.addi(21, 21, longint'($urandom_range(2047))));
    entry = gen.store(21, 20, 8 * word);
    r.store = entry;
    own(r, entry);
    r.store_value = gen.memory.read_word(line_va + 64'(8 * word));
    if (r.kind == STORE_FENCE) begin
      entry = gen.fence();
      r.fence = entry;
      own(r, entry);
    end else begin
      void'(top.slow_copy(gen, 22, 20, 8 * (1 + k % 4)));
      for (int n = 1; n <= 3; n++) begin
        entry = gen.load(16 + n, 22, 8 * ((word + 2 * n) % 8));
        r.loads.push_back(entry);
        own(r, entry);
      end
    end
  endfunction

  // One store to a line that is not cached, then a fence or three loads of
  // the line. The L2 offers a snoop of the line, an invalidation in even
  // rounds and a downgrade in odd ones, in the cycle after each grant
  // acknowledgement of it. The store must be written on the first grant of
  // its line in M (Interface Specification, section 7.1): the fence must
  // complete and the loads return within STORE_BOUND cycles, the line must
  // be requested once by GetM in the fence rounds, and the first snoop
  // answer there must carry the store.
  task test_store_snoop_after_ack();
    wd_tb_gen gen = new("store_snoop_after_ack");
    int       worst_fence = -1;
    int       worst_load = -1;
    int       worst_snoop_wait = -1;
    int       most_grants = 0;
    top.watchdog = 200000;
    gen.setup();
    top.seed_page(gen, STORE_AREA);
    void'(gen.load_address(20, STORE_AREA));
    void'(gen.load(16, 20, 0));
    for (int k = 0; k < STORE_ROUNDS; k++) store_round(gen, k);
    top.pause(gen);

    start(gen);
    top.l2.snoop_pct = 0;
    run_trace(100000);

    foreach (rounds[i]) begin
      wd_tb_progress_round r = rounds[i];
      string               after = "fence";
      string               snoop = "invalidation";
      string               what;
      if (r.kind == STORE_LOADS) after = "loads";
      if (r.number % 2 == 1) snoop = "downgrade";
      what = $sformatf("round %0d (%s, %s, line %h)", r.number, after, snoop, r.line);
      if (r.grants > most_grants) most_grants = r.grants;
      $display("measure: %s: %0d requests (%0d GetM), %0d grants (%0d in M), first acknowledgement in M %0d, %0d snoops offered, %0d accepted, stopped %0d",
               what, r.requests, r.getm, r.grants, r.grants_m, r.first_m_ack, r.snoops_offered,
               r.snoops_accepted, r.stopped);
      if (r.kind == STORE_FENCE) begin
        int wait_cycles;
        if (r.first_m_ack < 0) begin
          log.error("store", $sformatf("%s: no grant of the line in M acknowledged", what));
          continue;
        end
        if (r.getm != 1)
          log.error("store", $sformatf("%s: %0d GetM for the line, the store must be written on the first grant in M",
                                       what, r.getm));
        if (r.fence_uop == null || !r.fence_uop.done) begin
          log.error("store", $sformatf("%s: fence never completed", what));
          continue;
        end
        wait_cycles = int'(r.fence_uop.done_cycle - r.first_m_ack);
        if (wait_cycles > worst_fence) worst_fence = wait_cycles;
        if (wait_cycles > STORE_BOUND)
          log.error("store", $sformatf("%s: fence completed %0d cycles after the first acknowledgement in M, bound %0d",
                                       what, wait_cycles, STORE_BOUND));
        if (r.answer_seen < 0 || r.m_snoop_accepted < 0)
          log.error("store", $sformatf("%s: no snoop accepted and answered after the grant in M", what));
        else begin
          int snoop_wait = int'(r.m_snoop_accepted - r.first_m_ack - 1);
          if (snoop_wait > worst_snoop_wait) worst_snoop_wait = snoop_wait;
          if (snoop_wait > STORE_SNOOP_WAIT + STORE_SNOOP_MARGIN)
            log.error("store", $sformatf("%s: snoop offered after the acknowledgement in %0d accepted %0d cycles later, bound %0d",
                                         what, r.first_m_ack, snoop_wait, STORE_SNOOP_WAIT + STORE_SNOOP_MARGIN));
        end
      end else begin
        if (r.load_uops.size() != r.loads.size())
          log.error("store", $sformatf("%s: %0d of %0d loads decoded", what, r.load_uops.size(), r.loads.size()));
        foreach (r.load_uops[k]) begin
          wd_tb_uop load = r.load_uops[k];
          longint   from = load.issue_cycle > r.first_ack ? load.issue_cycle : r.first_ack;
          int       wait_cycles;
          if (!load.result_seen) begin
            log.error("store", $sformatf("%s: load %0d never returned", what, k));
            continue;
          end
          wait_cycles = int'(load.result_cycle - from);
          if (wait_cycles > worst_load) worst_load = wait_cycles;
          if (wait_cycles > STORE_BOUND)
            log.error("store", $sformatf("%s: load %0d returned %0d cycles after its issue or the first grant acknowledgement, bound %0d",
                                         what, k, wait_cycles, STORE_BOUND));
        end
      end
    end
    top.measure("store_snoop_after_ack_fence_wait_max", $sformatf("%0d", worst_fence));
    top.measure("store_snoop_after_ack_load_wait_max", $sformatf("%0d", worst_load));
    top.measure("store_snoop_after_ack_grants_max", $sformatf("%0d", most_grants));
    top.measure("store_snoop_after_ack_snoop_wait_max", $sformatf("%0d", worst_snoop_wait));
    top.measure("store_snoop_after_ack_snoop_answer_max", $sformatf("%0d", top.l2.worst_snoop));
    top.expect_at_least("uops committed", top.core.committed, gen.trace.insns.size());
    top.finish_counters();
  endtask

  // ==========================================================================
  // A run of LRs of one line
  // ==========================================================================

  // No snoop during the first CHAIN_QUIET LRs, so that holds of the line
  // follow one another. Later an invalidation or downgrade of the LR's line
  // is offered CHAIN_SNOOP_GAP to 4 * CHAIN_SNOOP_GAP cycles after the one
  // before was accepted, and its wait from the offer is judged.
  function void watch_chain();
    wd_l2_snp_t  snp = top.vif.l2_lsu_snp;
    wd_st_done_t done = top.vif.lsu_core_st_done;
    longint      cycle = top.cycle;

    if (done.valid) begin
      wd_tb_uop uop = top.core.find_live(int'(done.rob_tag));
      if (uop != null && !uop.wrong_path && uop.dec.op == OP_LR && chain_lr.exists(uop.index))
        chain_lrs_done++;
    end

    if (snp.valid && snp.line == chain_line && top.vif.lsu_l2_snp_ready && chain_offered >= 0) begin
      int wait_cycles = int'(cycle - chain_offered);
      chain_accepted++;
      if (wait_cycles > chain_worst) chain_worst = wait_cycles;
      if (wait_cycles > CHAIN_HOLD_WAIT + CHAIN_MARGIN)
        log.error("chain", $sformatf("snoop of line %h offered in %0d accepted %0d cycles later, bound %0d",
                                     chain_line, chain_offered, wait_cycles, CHAIN_HOLD_WAIT + CHAIN_MARGIN));
      chain_offered = -1;
      chain_next = cycle + longint'($urandom_range(4 * CHAIN_SNOOP_GAP, CHAIN_SNOOP_GAP));
    end

    if (chain_lrs_done < CHAIN_QUIET || chain_offered >= 0 || cycle < chain_next) return;
    if (top.l2.snoop_pending(chain_line) || top.l2.grant_open.exists(chain_line) ||
        top.l2.pending_grant(chain_line) || top.l2.state_of(chain_line) == MESI_I)
      return;
    top.l2.inject_snoop(chain_line, chain_snoops % 3 == 2 ? SNP_DOWN : SNP_INV, 0);
    chain_snoops++;
    chain_offered = cycle + 1;
  endfunction

  // LR after LR of one line with no SC, each behind a store to a fresh line
  // that the L2 grants 20 to 44 cycles after the request. The holds of the
  // line must follow section 7.1 (the miss-handling checker's
  // a_hold_bound), every snoop of the line must be accepted within the
  // shared register's bound from its offer, and every LR must complete.
  task test_lr_run_hold();
    wd_tb_gen gen = new("lr_run_hold");
    int       lr_count = 0;
    top.watchdog = 600000;
    gen.setup();
    for (int page = 0; page < 4; page++) top.seed_page(gen, CHAIN_AREA + 64'(4096 * page));
    top.seed_page(gen, {CHAIN_LOCK[63:12], 12'h000});
    chain_line = wd_tb_directed::line_of(CHAIN_LOCK);
    void'(gen.load_address(20, CHAIN_LOCK));
    for (int page = 0; page < 4; page++) begin
      void'(gen.load_address(21, CHAIN_AREA + 64'(4096 * page)));
      void'(gen.load(16, 21, 0));
    end
    void'(gen.load_address(21, CHAIN_AREA + 64'h40));
    top.pause(gen);
    for (int i = 0; i < CHAIN_LRS; i++) begin
      int entry;
      void'(gen.addi(22, 22, 1));
      void'(gen.store(22, 21, 0));
      void'(gen.addi(21, 21, 64));
      entry = gen.lr(23, 20);
      chain_lr[entry] = 1;
      lr_count++;
    end
    top.pause(gen);

    start(gen);
    top.l2.snoop_pct = 0;
    top.l2.min_latency = 20;
    top.l2.max_latency = 44;
    chain_next = 0;
    run_trace(400000);

    $display("measure: %0d LRs completed, %0d snoops of the LR line offered, %0d accepted, worst wait %0d cycles",
             chain_lrs_done, chain_snoops, chain_accepted, chain_worst);
    top.measure("lr_run_hold_snoop_wait_max", $sformatf("%0d", chain_worst));
    top.measure("lr_run_hold_snoop_answer_max", $sformatf("%0d", top.l2.worst_snoop));
    top.expect_at_least("LRs completed", chain_lrs_done, lr_count);
    top.expect_at_least("snoops of the LR line accepted", chain_accepted, 8);
    top.expect_at_least("uops committed", top.core.committed, gen.trace.insns.size());
    top.finish_counters();
  endtask

endclass
