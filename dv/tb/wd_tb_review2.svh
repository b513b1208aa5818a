// ============================================================================
// wd_tb_review2.svh  Review cases: misses and forwarding of squashed loads
// ============================================================================

// One round: a wrong-path load squashed while its miss or forwarding wait is
// open, and what the ports showed of it
class wd_tb_squash_round;

  int          number;
  logic [37:0] line;
  int          amo_index = -1;
  wd_tb_uop    wrong;
  wd_tb_uop    amo;

  longint      issue = -1;
  longint      squash = -1;
  longint      offered = -1;
  longint      request = -1;
  int          id;
  longint      fill = -1;
  bit          fill_error;
  longint      result = -1;
  longint      amo_done = -1;
  bit          error_cleared;

  bit          channel_held;
  longint      held_from = -1;
  bit          snoop_injected;
  longint      snoop = -1;
  longint      snoop_answer = -1;

  // Squash placed around a grant held behind an invalidation
  bit          grant_error;
  int          offset;
  int          branch_index = -1;
  wd_tb_uop    branch;
  bit          planned;
  longint      grant = -1;
  longint      snoop_taken = -1;
  logic [43:0] check_word;
  logic [63:0] check_value;
  longint      written = -1;

endclass

class wd_tb_review2;

  localparam logic [63:0] SQUASH_AREA = wd_tb_ptw::RAM_VA + 64'h000d_0000;
  localparam logic [63:0] BURST_AREA  = SQUASH_AREA + 64'h3000;
  localparam int          MSHRS       = 16;
  localparam longint      HOLD_CYCLE  = 64'sh7fff_ffff_ffff;

  // Cases of the review row
  localparam int CASE_ERROR    = 0;
  localparam int CASE_SNOOP    = 1;
  localparam int CASE_WAIT     = 2;
  localparam int CASE_PREGRANT = 3;

  // Grant of a squashed miss, in cycles after the L2 takes its GetS, and
  // the squash positions around it
  localparam int GRANT_DELAY   = 24;
  int            pregrant_offsets[9] = '{-23, -12, -3, -2, -1, 0, 1, 2, 3};

  wd_tb_review       top;
  wd_tb_log          log;
  int                kind;
  string             name;

  wd_tb_squash_round rounds[$];
  wd_tb_squash_round by_line[logic [37:0]];
  wd_tb_squash_round by_amo[int];
  wd_tb_squash_round by_branch[int];
  wd_tb_squash_round current;
  int                burst_index = -1;
  bit                burst_started;
  bit                open_ids[int];
  int                peak_open;
  int                saved_ready_pct;
  int                hits[string];

  function new(wd_tb_tests env);
    void'($cast(top, env));
    log = env.log;
  endfunction

  task run(string test);
    name = test;
    case (test)
      "review_squash_l2_error":  test_squash_miss(CASE_ERROR);
      "review_squash_snoop":     test_squash_miss(CASE_SNOOP);
      "review_squash_wait_data": test_squash_wait();
      "review_squash_pregrant":  test_squash_pregrant();
      default:                   log.error("test", $sformatf("no test named %s", test));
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

  function void expect_case(string what, int low);
    top.expect_at_least($sformatf("case %s", what), hit_count(what), low);
  endfunction

  // Runs the trace with the per-cycle monitor of this class after each step
  task run_rounds(longint limit);
    longint start = top.cycle;
    top.core.last_commit_cycle = top.cycle;
    while (!top.core.finished()) begin
      top.step();
      watch();
      if (top.cycle - start > limit) begin
        log.error("watchdog", $sformatf("trace not finished after %0d cycles (%0d of %0d decoded)",
                                        limit, top.core.next_index, top.core.trace.insns.size()));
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
    top.steering = 0;
    top.rec_watch = 0;
    l2_release();
  endtask

  function void l2_release();
    foreach (rounds[i])
      if (rounds[i].channel_held) begin
        rounds[i].channel_held = 0;
        top.l2.req_ready_pct = saved_ready_pct;
      end
  endfunction

  function void report();
    foreach (hits[what]) $display("measure: %s case %s reached %0d times", name, what, hits[what]);
    $display("measure: %s: %0d rounds, %0d recoveries", name, rounds.size(), top.recover_cycles.size());
    if (burst_index >= 0)
      $display("measure: %s: most GetS and GetM open at once after the rounds %0d", name, peak_open);
  endfunction

  // Sixteen loads of fresh lines after the rounds, all issued before the
  // first fill can return. Every MSHR must be free again, so the L2 port
  // must see all sixteen requests open at once.
  function void add_burst(wd_tb_gen gen);
    top.pause(gen);
    void'(gen.load_address(26, BURST_AREA));
    for (int i = 0; i < MSHRS; i++) begin
      int entry = gen.load(16 + i % 4, 26, 64 * i + 8 * (i % 8));
      if (i == 0) burst_index = entry;
    end
    void'(gen.alu("add", 25, 16, 17));
  endfunction

  // ==========================================================================
  // Per-cycle monitor
  // ==========================================================================

  function void watch();
    longint cycle = top.cycle;

    // Uops of the rounds, as they decode
    if (top.core.by_cycle.exists(cycle))
      foreach (top.core.by_cycle[cycle][i]) begin
        wd_tb_uop uop = top.core.by_cycle[cycle][i];
        if (uop.wrong_path && uop.is_load()) begin
          logic [37:0] line = wd_tb_directed::line_of(uop.insn.address);
          if (kind == CASE_WAIT) begin
            if (current != null && current.wrong == null && current.line == line) current.wrong = uop;
          end else if (by_line.exists(line) && by_line[line].wrong == null) by_line[line].wrong = uop;
        end
        if (!uop.wrong_path && by_amo.exists(uop.index) && by_amo[uop.index].amo == null) begin
          by_amo[uop.index].amo = uop;
          current = by_amo[uop.index];
        end
        // The round's branch waits until its recovery is placed
        if (!uop.wrong_path && by_branch.exists(uop.index) && by_branch[uop.index].branch == null) begin
          by_branch[uop.index].branch = uop;
          uop.exec_cycle = HOLD_CYCLE;
        end
        if (!uop.wrong_path && uop.index == burst_index) burst_started = 1;
      end

    watch_ports();
    foreach (rounds[i]) watch_round(rounds[i]);
  endfunction

  function void watch_ports();
    wd_l2_req_t req = top.vif.lsu_l2_req;
    wd_l2_rsp_t rsp = top.vif.l2_lsu_rsp;

    // Requests and fills open at the L2 port
    if (req.valid && top.vif.l2_lsu_req_ready && req.op inside {L2_GETS, L2_GETM})
      open_ids[int'(req.id)] = 1;
    if (rsp.valid && top.vif.lsu_l2_rsp_ready && rsp.last && rsp.op != RSP_EVICT_ACK)
      open_ids.delete(int'(rsp.id));
    if (burst_started && open_ids.size() > peak_open) peak_open = open_ids.size();

    // No access fault reaches a load of the correct path in these tests
    foreach (top.vif.lsu_core_result[p]) begin
      wd_result_t result = top.vif.lsu_core_result[p];
      wd_tb_uop   uop;
      if (!result.valid || !result.exc) continue;
      uop = top.core.find_live(int'(result.rob_tag));
      if (uop != null && !uop.wrong_path)
        log.error("review", $sformatf("port %0d gave access fault %0d (tval %h) in cycle %0d to a live load: %s",
                                      p, result.cause, result.tval, top.cycle, uop.describe()));
    end
  endfunction

  function void watch_round(wd_tb_squash_round r);
    longint     cycle = top.cycle;
    wd_l2_req_t req = top.vif.lsu_l2_req;
    wd_l2_rsp_t rsp = top.vif.l2_lsu_rsp;

    if (kind == CASE_PREGRANT) plan_pregrant(r);
    if (r.wrong == null) return;
    if (r.wrong.issued && r.issue < 0) r.issue = r.wrong.issue_cycle;
    if (r.wrong.squashed && r.squash < 0) r.squash = r.wrong.squash_cycle;

    // The squashed load's result, which must never be given after its squash
    foreach (top.vif.lsu_core_result[p])
      if (top.vif.lsu_core_result[p].valid && r.result < 0 && r.squash < 0 &&
          int'(top.vif.lsu_core_result[p].rob_tag) == int'(r.wrong.dec.rob_tag))
        r.result = cycle;

    // First request for the line after the wrong-path load issued, and its fill
    if (r.issue >= 0 && req.valid && req.addr[43:6] == r.line && req.op inside {L2_GETS, L2_GETM}) begin
      if (r.offered < 0) r.offered = cycle;
      if (top.vif.l2_lsu_req_ready && r.request < 0) begin
        r.request = cycle;
        r.id = int'(req.id);
      end
    end
    if (r.request >= 0 && r.fill < 0 && rsp.valid && top.vif.lsu_l2_rsp_ready && rsp.last &&
        int'(rsp.id) == r.id && rsp.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M}) begin
      r.fill = cycle;
      r.fill_error = rsp.error;
    end

    case (kind)
      CASE_ERROR: begin
        // A miss that never reached the L2 leaves the error armed, and the
        // later load of the line must not meet it
        if (r.request < 0 && r.squash >= 0 && cycle >= r.squash + 30 && !r.error_cleared) begin
          top.l2.error_count.delete(r.line);
          r.error_cleared = 1;
        end
      end
      CASE_SNOOP: watch_snoop(r);
      CASE_PREGRANT: watch_pregrant(r);
      default: begin
        if (r.amo != null && r.amo_done < 0 && top.vif.lsu_core_st_done.valid &&
            int'(top.vif.lsu_core_st_done.rob_tag) == int'(r.amo.dec.rob_tag))
          r.amo_done = cycle;
      end
    endcase
  endfunction

  // The request channel is held from the wrong-path load's issue, so that
  // its GetS waits at the port with the MSHR open. An invalidation of the
  // line is injected when the GetS is first offered, and the channel opens
  // again once the snoop is answered and the load is squashed.
  function void watch_snoop(wd_tb_squash_round r);
    longint      cycle = top.cycle;
    wd_l2_snp_t  snp = top.vif.l2_lsu_snp;
    wd_l2_srsp_t srsp = top.vif.lsu_l2_srsp;

    if (r.issue >= 0 && r.held_from < 0) begin
      top.l2.req_ready_pct = 0;
      r.channel_held = 1;
      r.held_from = cycle;
    end
    if (r.offered >= 0 && !r.snoop_injected && top.l2.snoopable(r.line)) begin
      top.l2.inject_snoop(r.line, SNP_INV, 0);
      r.snoop_injected = 1;
    end
    if (snp.valid && top.vif.lsu_l2_snp_ready && snp.op == SNP_INV && snp.line == r.line && r.snoop < 0 &&
        r.snoop_injected)
      r.snoop = cycle;
    if (r.snoop >= 0 && r.snoop_answer < 0 && srsp.valid && srsp.line == r.line &&
        srsp.op inside {SRSP_ACK, SRSP_ACK_DATA})
      r.snoop_answer = cycle;
    if (r.channel_held && (r.snoop_answer >= 0 && r.squash >= 0 && cycle >= r.squash + 2 ||
                           cycle > r.held_from + 60)) begin
      r.channel_held = 0;
      top.l2.req_ready_pct = saved_ready_pct;
    end
  endfunction

  // The L2 holds the grant GRANT_DELAY cycles after it takes the GetS of
  // the squashed load, and the branch recovers at the round's offset from
  // that grant. A branch whose wrong path sent no GetS is let go after 200
  // cycles, with the line's error and invalidation disarmed.
  function void plan_pregrant(wd_tb_squash_round r);
    longint cycle = top.cycle;
    longint at;
    if (r.planned || r.branch == null) return;
    if (r.request >= 0) begin
      foreach (top.l2.responses[i]) begin
        wd_tb_l2_rsp_t held;
        if (int'(top.l2.responses[i].id) != r.id || top.l2.responses[i].data_read ||
            !(top.l2.responses[i].op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M}))
          continue;
        held = top.l2.responses[i];
        top.l2.responses.delete(i);
        held.ready_at = r.request + GRANT_DELAY;
        top.l2.push_response(held);
        break;
      end
      at = r.request + GRANT_DELAY + r.offset;
      r.branch.exec_cycle = at > cycle ? at : cycle + 1;
      r.planned = 1;
    end else if (r.branch.d_cycle >= 0 && cycle > r.branch.d_cycle + 200) begin
      r.branch.exec_cycle = cycle + 1;
      r.planned = 1;
      top.l2.pregrant_line.delete(r.line);
      top.l2.error_count.delete(r.line);
    end
  endfunction

  // The invalidation the L2 orders ahead of the grant, the grant's first
  // beat, and the second agent's write of the round's check doubleword,
  // made once the answer is taken so that the grant carries it. After the
  // squash no result or replay may name the squashed load, unless a live
  // load that took its tag can own it.
  function void watch_pregrant(wd_tb_squash_round r);
    longint      cycle = top.cycle;
    wd_l2_snp_t  snp = top.vif.l2_lsu_snp;
    wd_l2_srsp_t srsp = top.vif.lsu_l2_srsp;
    wd_l2_rsp_t  rsp = top.vif.l2_lsu_rsp;
    int          tag = int'(r.wrong.dec.rob_tag);
    wd_tb_uop    live;

    if (r.request >= 0 && r.snoop < 0 && snp.valid && top.vif.lsu_l2_snp_ready && snp.op == SNP_INV &&
        snp.line == r.line)
      r.snoop = cycle;
    if (r.snoop >= 0 && srsp.valid && srsp.line == r.line && srsp.op inside {SRSP_ACK, SRSP_ACK_DATA}) begin
      if (r.snoop_answer < 0) r.snoop_answer = cycle;
      if (r.snoop_taken < 0 && top.vif.l2_lsu_srsp_ready && srsp.last) r.snoop_taken = cycle;
    end
    if (r.request >= 0 && r.grant < 0 && rsp.valid && top.vif.lsu_l2_rsp_ready && !rsp.beat &&
        int'(rsp.id) == r.id && rsp.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M})
      r.grant = cycle;
    if (r.snoop_taken >= 0 && r.written < 0) begin
      top.l2.memory.agent_write(64'(r.check_word), r.check_value, cycle, r.snoop_answer);
      r.written = cycle;
    end

    if (r.squash < 0 || cycle <= r.squash) return;
    live = top.core.find_live(tag);
    foreach (top.vif.lsu_core_result[p])
      if (top.vif.lsu_core_result[p].valid && int'(top.vif.lsu_core_result[p].rob_tag) == tag &&
          (live == null || !live.claimed && (!live.issued || cycle < live.issue_cycle + 4)))
        log.error("review", $sformatf("round %0d: port %0d result in cycle %0d for tag %0d of the load squashed in %0d",
                                      r.number, p, cycle, tag, r.squash));
    if (top.vif.lsu_core_replay.valid && int'(top.vif.lsu_core_replay.rob_tag) == tag &&
        (live == null || !live.claimed && !live.result_seen))
      log.error("review", $sformatf("round %0d: replay in cycle %0d for tag %0d of the load squashed in %0d",
                                    r.number, cycle, tag, r.squash));
  endfunction

  // ==========================================================================
  // L2 error or invalidation on the MSHR of a squashed load
  // ==========================================================================

  // Each round holds a branch whose wrong path loads a fresh line through
  // a late base, so the load issues on the back end and misses. The
  // recovery is placed 3 to 10 cycles after that issue, while the miss is
  // open. In the error test the L2 answers the line's first GetS with an
  // error. In the snoop test the GetS is held at the port and the line is
  // invalidated while the MSHR waits on it. The correct path loads another
  // fresh line at once, so a live load takes the squashed load's queue
  // entry and waits on a fill of its own when the squashed miss ends, and
  // loads the squashed line again after the fill. Every load must return
  // its data, no access fault may reach a live load, and a burst of sixteen
  // misses after the rounds must find every MSHR free.
  function void squash_miss_round(wd_tb_gen gen, int number);
    wd_tb_squash_round r = new();
    wd_tb_gen          wrong = new("wrong");
    logic [63:0]       target = SQUASH_AREA + 64'(128 * number);
    logic [63:0]       other = SQUASH_AREA + (kind == CASE_PREGRANT ? 64'h1800 : 64'h2000) +
                               64'(128 * number);
    logic [63:0]       paddr;
    int                branch;

    r.number = number;
    r.line = wd_tb_directed::line_of(target);
    rounds.push_back(r);
    by_line[r.line] = r;
    if (kind == CASE_ERROR) top.l2.error_count[r.line] = 1;
    if (kind == CASE_PREGRANT) begin
      r.grant_error = number % 2 == 0;
      r.offset = pregrant_offsets[(number / 2) % $size(pregrant_offsets)];
      if (r.grant_error) top.l2.error_count[r.line] = 1;
      top.l2.pregrant_line[r.line] = 1;
      void'(wd_tb_ptw::translate(target + 64'(8 * ((number + 5) % 8)), paddr));
      r.check_word = paddr[43:0];
      r.check_value = {32'($urandom()), 32'($urandom())};
    end

    top.pause(gen);
    void'(gen.load_address(21, target));
    void'(gen.load_address(23, other));
    void'(top.slow_copy(gen, 22, 21, 3));
    void'(gen.load(17, 20, 8 * (number % 32)));
    branch = gen.branch();
    wrong.regs = gen.regs;
    wrong.pc = gen.pc;
    void'(wrong.load(18, 22, 8 * (number % 8)));
    void'(wrong.alu("add", 19, 18, 17));
    gen.trace.wrong_path[branch] = wrong.trace.insns;
    gen.trace.mispredict[branch] = 0;
    if (kind == CASE_PREGRANT) begin
      r.branch_index = branch;
      by_branch[branch] = r;
    end

    void'(gen.load(16, 23, 8 * (number % 8)));
    void'(top.slow_copy(gen, 24, 21, kind == CASE_PREGRANT ? 60 : 160));
    void'(gen.load(18, 24, 8 * ((number + 3) % 8)));
    void'(gen.alu("add", 25, 16, 18));
    // A dead load of the doubleword the second agent writes before the grant
    if (kind == CASE_PREGRANT) begin
      void'(gen.load(19, 24, 8 * ((number + 5) % 8)));
      void'(gen.addi(19, 0, 0));
    end
  endfunction

  task test_squash_miss(int which);
    wd_tb_gen gen = new(which == CASE_ERROR ? "review_squash_l2_error" : "review_squash_snoop");
    int       count = 24;
    kind = which;
    top.watchdog = 400000;
    top.setup_program(gen);
    for (logic [63:0] page = SQUASH_AREA; page < SQUASH_AREA + 64'h4000; page += 4096)
      top.seed_page(gen, page);
    for (int number = 0; number < count; number++) squash_miss_round(gen, number);
    add_burst(gen);
    top.pause(gen);
    void'(gen.addi(16, 16, 1));

    top.plan.delete();
    top.goals.delete();
    top.add_plan(wd_tb_recovery::TRIG_ISSUE_LOAD, 3, 10);
    top.start_run(gen);
    top.l2.snoop_pct = 0;
    top.l2.min_latency = 60;
    top.l2.max_latency = 70;
    top.core.issue_delay_pct = 0;
    saved_ready_pct = top.l2.req_ready_pct;
    run_rounds(300000);

    foreach (rounds[i]) judge_miss(rounds[i]);
    report();
    top.report_positions(name);
    top.expect_at_least("recoveries", top.recover_cycles.size(), count);
    if (which == CASE_ERROR) begin
      expect_case("error fill after the squash", 12);
      top.expect_at_least("error responses sent", top.l2.errors_sent, 12);
    end else begin
      expect_case("invalidation with the MSHR open, before the squash", 4);
      expect_case("invalidation with the MSHR open, at or after the squash", 4);
    end
    top.expect_at_least("GetS and GetM open at once after the rounds", peak_open, MSHRS);
    top.finish_counters();

    // A load's L2 error is never a bus error, which only a dropped store sets
    if (top.counters["BUSERR_STATUS"][0] !== 1'b0 || top.vif.lsu_core_buserr_irq !== 1'b0)
      log.error("buserr", $sformatf("BUSERR_STATUS %h, interrupt %b after errors on squashed loads only",
                                    top.counters["BUSERR_STATUS"], top.vif.lsu_core_buserr_irq));
  endtask

  function void judge_miss(wd_tb_squash_round r);
    if (r.wrong == null || r.issue < 0 || r.squash < 0) begin
      log.error("test", $sformatf("round %0d: wrong-path load %s, issue %0d, squash %0d", r.number,
                                  r.wrong == null ? "not decoded" : "decoded", r.issue, r.squash));
      return;
    end
    if (r.result >= 0 && r.result > r.squash)
      log.error("review", $sformatf("round %0d: result in cycle %0d for the load squashed in %0d",
                                    r.number, r.result, r.squash));
    if (kind == CASE_ERROR) begin
      if (r.request >= 0 && r.fill_error && r.fill > r.squash && r.squash > r.issue)
        hit("error fill after the squash");
      else if (r.request < 0) hit("no request for the squashed miss");
      else hit("fill before the squash or without an error");
    end else begin
      if (r.snoop < 0 || r.offered < 0 || r.snoop < r.offered || r.fill >= 0 && r.fill < r.snoop)
        hit("invalidation not met with the MSHR open");
      else if (r.snoop < r.squash) hit("invalidation with the MSHR open, before the squash");
      else hit("invalidation with the MSHR open, at or after the squash");
    end
    if (top.core.verbose)
      log.info("review", $sformatf("round %0d: issue %0d squash %0d offered %0d request %0d fill %0d error %0d snoop %0d-%0d",
                                   r.number, r.issue, r.squash, r.offered, r.request, r.fill,
                                   r.fill_error, r.snoop, r.snoop_answer));
  endfunction

  // ==========================================================================
  // Squash around a grant held behind an invalidation
  // ==========================================================================

  // The rounds of the miss test, with the L2 invalidating the line between
  // taking the squashed load's GetS and granting it, as the second agent
  // writing it first. The grant carries an L2 error in even rounds and data
  // in odd ones, and the recovery falls from the invalidation's offer to
  // three cycles after the grant's first beat. The correct path loads the
  // line again, once through a live register and once through a dead one
  // that reads the doubleword the second agent wrote, and the burst after
  // the rounds must find every MSHR free. The L1's view of every round
  // line is then checked by invalidations.
  task test_squash_pregrant();
    wd_tb_gen gen = new("review_squash_pregrant");
    int       count = 4 * $size(pregrant_offsets);
    string    variants[2] = '{"error", "data"};
    kind = CASE_PREGRANT;
    top.watchdog = 300000;
    top.setup_program(gen);
    for (logic [63:0] page = SQUASH_AREA; page < SQUASH_AREA + 64'h4000; page += 4096)
      top.seed_page(gen, page);
    for (int number = 0; number < count; number++) squash_miss_round(gen, number);
    add_burst(gen);
    top.pause(gen);
    void'(gen.addi(16, 16, 1));

    top.plan.delete();
    top.goals.delete();
    top.start_run(gen);
    top.steering = 0;
    top.l2.snoop_pct = 0;
    top.l2.min_latency = 60;
    top.l2.max_latency = 70;
    top.core.issue_delay_pct = 0;
    saved_ready_pct = top.l2.req_ready_pct;
    run_rounds(200000);
    sweep_lines();

    foreach (rounds[i]) judge_pregrant(rounds[i]);
    report();
    $display("measure: %s: worst snoop answer %0d cycles, %0d invalidations before a grant",
             name, top.l2.worst_snoop, top.l2.pregrant_snoops);
    top.expect_at_least("recoveries", top.recover_cycles.size(), count);
    foreach (variants[v]) begin
      expect_case({variants[v], ": squash before the invalidation is answered"}, 1);
      expect_case({variants[v], ": squash between the answer and the grant"}, 1);
      for (int position = -3; position <= 3; position++)
        expect_case({variants[v], ": squash at grant", wd_tb_killmeet::signed_text(position)}, 1);
    end
    top.expect_at_least("error responses sent", top.l2.errors_sent, count / 2);
    top.expect_at_least("GetS and GetM open at once after the rounds", peak_open, MSHRS);
    top.finish_counters();
  endtask

  // Each line is invalidated once the trace is done. An answer with data
  // is legal only for a line the L2 lists in E or M, and the L2 model checks
  // its bytes against the L2 data and the committed stores.
  task sweep_lines();
    wd_mesi_e listed[logic [37:0]];
    bit       open[logic [37:0]];
    foreach (rounds[i]) begin
      logic [37:0] line = rounds[i].line;
      if (!top.l2.snoopable(line)) begin
        log.error("review", $sformatf("round %0d: line %h busy at the L2 after the run", i, line));
        continue;
      end
      listed[line] = top.l2.state_of(line);
      open[line] = 1;
      top.l2.inject_snoop(line, SNP_INV, 0);
    end
    for (int wait_cycles = 0; wait_cycles < 1000 && open.size() > 0; wait_cycles++) begin
      wd_l2_srsp_t srsp;
      top.step();
      srsp = top.vif.lsu_l2_srsp;
      if (!srsp.valid || !top.vif.l2_lsu_srsp_ready || !open.exists(srsp.line) ||
          !(srsp.op inside {SRSP_ACK, SRSP_ACK_DATA}))
        continue;
      if (srsp.op == SRSP_ACK_DATA && !(listed[srsp.line] inside {MESI_E, MESI_M}))
        log.error("review", $sformatf("line %h answered with data while the L2 lists it in %s",
                                      srsp.line, listed[srsp.line].name()));
      if (srsp.last) open.delete(srsp.line);
    end
    if (open.size() > 0)
      log.error("review", $sformatf("%0d invalidations of round lines unanswered after 1000 cycles",
                                    open.size()));
    foreach (rounds[i])
      if (top.l2.state_of(rounds[i].line) != MESI_I)
        log.error("review", $sformatf("round %0d: line %h still listed in %s after its invalidation", i,
                                      rounds[i].line, top.l2.state_of(rounds[i].line).name()));
  endtask

  function void judge_pregrant(wd_tb_squash_round r);
    string  variant = r.grant_error ? "error" : "data";
    string  what = $sformatf("round %0d (%s grant, offset %0d)", r.number, variant, r.offset);
    longint position;
    if (r.wrong == null || r.issue < 0 || r.squash < 0) begin
      log.error("test", $sformatf("%s: wrong-path load %s, issue %0d, squash %0d", what,
                                  r.wrong == null ? "not decoded" : "decoded", r.issue, r.squash));
      return;
    end
    if (top.core.verbose)
      log.info("review", $sformatf("%s: issue %0d request %0d snoop %0d answer %0d-%0d grant %0d-%0d squash %0d result %0d",
                                   what, r.issue, r.request, r.snoop, r.snoop_answer, r.snoop_taken,
                                   r.grant, r.fill, r.squash, r.result));
    if (r.result >= 0 && r.result > r.squash)
      log.error("review", $sformatf("%s: result in cycle %0d for the load squashed in %0d", what,
                                    r.result, r.squash));
    if (r.request < 0) begin
      hit({variant, ": no GetS before the squash"});
      return;
    end
    if (r.grant < 0 || r.fill < 0 || r.snoop < 0 || r.snoop_taken < 0 || r.written < 0) begin
      log.error("test", $sformatf("%s: GetS taken %0d, invalidation accepted %0d, answer taken %0d, write %0d, grant %0d to %0d",
                                  what, r.request, r.snoop, r.snoop_taken, r.written, r.grant, r.fill));
      return;
    end
    if (r.snoop_taken >= r.grant || r.fill_error != r.grant_error)
      log.error("test", $sformatf("%s: answer taken %0d, grant %0d with error %0d", what, r.snoop_taken,
                                  r.grant, r.fill_error));
    position = r.squash - r.grant;
    if (position >= -3 && position <= 3)
      hit({variant, ": squash at grant", wd_tb_killmeet::signed_text(position)});
    else if (position > 3) hit({variant, ": squash after grant+3"});
    else if (r.squash <= r.snoop_taken) hit({variant, ": squash before the invalidation is answered"});
    else hit({variant, ": squash between the answer and the grant"});
  endfunction

  // ==========================================================================
  // Forwarding wait of a squashed load
  // ==========================================================================

  // An AMO waits for its ordered start behind a long-latency uop, and a
  // wrong-path load of the same doubleword issues on the back end after the
  // AMO's address is in the store queue. The AMO's data is not there, so
  // the load cannot return at I+4 and waits for it. The recovery is placed
  // 5 to 12 cycles after the load's issue, long before the AMO starts. The
  // first correct-path load takes the squashed load's queue entry but
  // issues only after the AMO completes, so a wake meant for the squashed
  // load shows as a result before its issue. The next load reads the AMO's
  // doubleword and must see the value the AMO wrote.
  function void squash_wait_round(wd_tb_gen gen, int number);
    wd_tb_squash_round r = new();
    wd_tb_gen          wrong = new("wrong");
    logic [63:0]       target = wd_tb_gen::HEAP + 64'h1000 + 64'(8 * (number % 32));
    int                branch;

    r.number = number;
    r.line = wd_tb_directed::line_of(target);
    rounds.push_back(r);

    top.pause(gen);
    void'(gen.load_address(21, target));
    void'(top.hold_commit(gen, 100));
    r.amo_index = gen.amo("amoadd", 24, 21, 11);
    by_amo[r.amo_index] = r;
    // Without tracking the address of the AMO is known only after the core
    // executes it, so the load's base comes well after that
    void'(top.slow_copy(gen, 22, 21, 30));
    branch = gen.branch();
    wrong.regs = gen.regs;
    wrong.pc = gen.pc;
    void'(wrong.load(18, 22, 0));
    void'(wrong.alu("add", 19, 18, 17));
    gen.trace.wrong_path[branch] = wrong.trace.insns;
    gen.trace.mispredict[branch] = 0;

    void'(top.slow_copy(gen, 23, 20, 140));
    void'(gen.load(16, 23, 8 * ((number + 5) % 32)));
    void'(gen.load(17, 21, 0));
    void'(gen.alu("add", 25, 16, 17));
  endfunction

  task test_squash_wait();
    wd_tb_gen gen = new("review_squash_wait_data");
    int       count = 16;
    kind = CASE_WAIT;
    top.watchdog = 400000;
    top.setup_program(gen);
    for (int number = 0; number < count; number++) squash_wait_round(gen, number);
    top.pause(gen);
    void'(gen.addi(16, 16, 1));

    top.plan.delete();
    top.goals.delete();
    top.add_plan(wd_tb_recovery::TRIG_ISSUE_LOAD, 5, 12);
    top.start_run(gen);
    top.l2.snoop_pct = 0;
    top.core.issue_delay_pct = 0;
    run_rounds(300000);

    foreach (rounds[i]) judge_wait(rounds[i]);
    report();
    top.report_positions(name);
    top.expect_at_least("recoveries", top.recover_cycles.size(), count);
    expect_case("load waiting on the AMO's data at its squash", 10);
    top.finish_counters();
  endtask

  // The round is the review case when the load had no result by its squash,
  // at least five cycles after its issue, and the AMO completed later
  function void judge_wait(wd_tb_squash_round r);
    if (r.wrong == null || r.issue < 0 || r.squash < 0 || r.amo == null) begin
      log.error("test", $sformatf("round %0d: wrong-path load %s, issue %0d, squash %0d, AMO %s",
                                  r.number, r.wrong == null ? "not decoded" : "decoded", r.issue,
                                  r.squash, r.amo == null ? "not decoded" : "decoded"));
      return;
    end
    if (r.amo_done < 0)
      log.error("review", $sformatf("round %0d: AMO never completed: %s", r.number, r.amo.describe()));
    if (r.result < 0 && r.squash >= r.issue + 5 && r.amo_done > r.squash)
      hit("load waiting on the AMO's data at its squash");
    else hit("load returned or squashed early");
    if (top.core.verbose)
      log.info("review", $sformatf("round %0d: issue %0d squash %0d result %0d AMO done %0d",
                                   r.number, r.issue, r.squash, r.result, r.amo_done));
  endfunction

endclass
