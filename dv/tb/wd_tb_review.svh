// ============================================================================
// wd_tb_review.svh  Review cases: lookup at walk end, ninth-slot crossing
// ============================================================================

// One round of a review test and what the ports showed of it
class wd_tb_review_round;

  int          number;
  int          offset;
  int          producer = -1;
  int          walker = -1;
  int          target = -1;
  int          younger = -1;
  logic [35:0] walk_page;
  logic [35:0] target_page;
  logic [37:0] first_line;
  logic [37:0] second_line;

  bit          planned;
  bit          finished;
  longint      walk_request = -1;
  longint      walk_response = -1;
  longint      target_issue = -1;
  longint      target_walk = -1;
  longint      target_walk_response = -1;
  longint      target_done = -1;
  longint      snoop_due = -1;
  longint      snoop_accepted = -1;
  longint      snoop_offered = -1;
  longint      second_miss = -1;
  longint      must_show_from = -1;
  longint      first_shown = -1;
  longint      target_squash = -1;
  longint      ready_low[$];
  longint      other_issue = -100;
  int          older_at[longint];
  int          older_live;
  int          shown_cycles;
  bit          strict;
  bit          alone;

  // First decoded uops of the round, kept across the flush that decodes
  // them again
  wd_tb_uop    first_target;
  wd_tb_uop    first_younger;

endclass

class wd_tb_review extends wd_tb_rules;

  localparam longint      HOLD_CYCLE = 64'sh7fff_ffff_ffff;
  localparam logic [63:0] CROSS_AREA = wd_tb_ptw::RAM_VA + 64'h000b_0000;
  localparam int          OLDER_LOADS = 10;

  // Rounds and the uops decoded for them
  bit                review_watch;
  bit                review_store;
  wd_tb_review_round review_rounds[$];
  int                review_next;
  wd_tb_review_round review_round;
  wd_tb_uop          review_latest[int];

  // Cases reached and checks run
  int                review_hits[string];
  int                review_checked[string];

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "review_walk_end_load":  test_review_walk_end(0);
      "review_walk_end_store": test_review_walk_end(1);
      "review_ninth_cross":    test_review_ninth_cross();
      default:                 super.dispatch(name);
    endcase
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function void review_hit(string what);
    if (review_hits.exists(what)) review_hits[what]++;
    else review_hits[what] = 1;
  endfunction

  function void review_count(string what);
    if (review_checked.exists(what)) review_checked[what]++;
    else review_checked[what] = 1;
  endfunction

  function int review_hit_count(string what);
    return review_hits.exists(what) ? review_hits[what] : 0;
  endfunction

  function wd_tb_uop review_uop(int index);
    if (index < 0 || !review_latest.exists(index)) return null;
    return review_latest[index];
  endfunction

  function wd_tb_review_round new_review_round(int number, int offset);
    wd_tb_review_round r = new();
    r.number = number;
    r.offset = offset;
    review_rounds.push_back(r);
    return r;
  endfunction

  // Rounds start at the decode of their first record and end at the next
  // round's first decode
  function void review_decode(wd_tb_uop uop);
    if (uop.wrong_path) return;
    review_latest[uop.index] = uop;
    if (review_next < review_rounds.size() && uop.index >= review_rounds[review_next].producer) begin
      if (review_round != null) finish_review_round(review_round);
      review_round = review_rounds[review_next++];
    end
    if (review_round == null) return;
    if (uop.index == review_round.target && review_round.first_target == null)
      review_round.first_target = uop;
    if (uop.index == review_round.younger && review_round.first_younger == null)
      review_round.first_younger = uop;
  endfunction

  task start_review(wd_tb_gen gen);
    start_block();
    busy_system(0);
    load_program(gen.trace);
    core.bubble_pct = 0;
    core.issue_delay_pct = 0;
    core.commit_min = 1;
    l2.snoop_pct = 0;
    ptw.ready_percent = 100;
    stall_limit = 2000;
    review_watch = 1;
    review_next = 0;
    review_round = null;
    review_latest.delete();
  endtask

  // The cycle watchdog of the run catches a load or store left waiting
  task run_review(longint limit);
    longint start = cycle;
    core.last_commit_cycle = cycle;
    while (!core.finished()) begin
      step();
      review_cycle();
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
      review_cycle();
    end
    if (review_round != null) finish_review_round(review_round);
    review_watch = 0;
  endtask

  function void report_review(string test);
    foreach (review_hits[what]) $display("measure: %s case %s reached %0d times", test, what, review_hits[what]);
    foreach (review_checked[what]) $display("measure: %s check %s ran %0d times", test, what, review_checked[what]);
    $display("measure: %s: %0d rounds", test, review_rounds.size());
  endfunction

  function void expect_case(string what, int low);
    if (review_hit_count(what) < low)
      log.error("test", $sformatf("case %s reached %0d times, expected at least %0d", what,
                                  review_hit_count(what), low));
  endfunction

  // ==========================================================================
  // Per-cycle planning, after the cycle's outputs were sampled
  // ==========================================================================

  function void review_cycle();
    if (!review_watch) return;
    if (core.by_cycle.exists(cycle))
      foreach (core.by_cycle[cycle][i]) review_decode(core.by_cycle[cycle][i]);
    if (review_round == null || review_round.finished) return;
    if (review_round.walker >= 0) plan_walk_end();
    else plan_cross();
  endfunction

  // ==========================================================================
  // Monitors, with the cycle's transfers settled
  // ==========================================================================

  virtual function void observe();
    super.observe();
    if (!review_watch || review_round == null || review_round.finished) return;
    if (review_round.walker >= 0) watch_walk_end();
    else watch_cross();
  endfunction

  function void finish_review_round(wd_tb_review_round r);
    if (r.finished) return;
    r.finished = 1;
    if (r.walker >= 0) finish_walk_end(r);
    else finish_cross(r);
  endfunction

  // ==========================================================================
  // C2: DTLB lookup in the cycle a walk ends
  // ==========================================================================

  // A younger load starts a walk on one cold page. The test holds the walk
  // response and the base of the oldest load or store, which misses on a
  // second cold page, and places its E2 from two cycles before to two
  // cycles after the response cycle. A walk ends in the cycle of its
  // response, and a lookup in that cycle starts no walk, so the missing uop
  // completes only through a wake it takes in its E2, E3 or E4 (a store in
  // its E2 or E3) and a walk of its own page (Microarchitecture, section
  // 3.6). Commit waits for it, so a lost wake stops commit and the run's
  // watchdog fails the test.
  function void walk_end_round(wd_tb_gen gen, int number, int offset, bit store);
    wd_tb_review_round r;
    logic [63:0]       target_base = cold_page(2 * number);
    logic [63:0]       walk_base = cold_page(2 * number + 1);
    int                slot = 8 * (number % 32);
    seed_page(gen, target_base);
    seed_page(gen, walk_base);
    void'(gen.load_address(20, target_base));
    void'(gen.load_address(22, walk_base));
    pause(gen);
    r = new_review_round(number, offset);
    r.target_page = 36'(target_base >> 12);
    r.walk_page = 36'(walk_base >> 12);
    r.producer = slow_copy(gen, 21, 20, 6);
    r.target = store ? gen.store(11, 21, slot) : gen.load(16, 21, slot);
    r.walker = gen.load(17, 22, slot + 8);
    if (!store) begin
      void'(gen.alu("add", 18, 16, 17));
      return;
    end
    // The stored doubleword is read back once the round has drained, since
    // a load of the page inside the round could start the walk itself
    pause(gen);
    void'(gen.load(18, 21, slot));
  endfunction

  task test_review_walk_end(bit store);
    string    name = store ? "review_walk_end_store" : "review_walk_end_load";
    wd_tb_gen gen = new(name);
    int       number = 0;
    int       offsets[5] = '{0, -1, 1, -2, 2};
    watchdog = 200000;
    review_store = store;
    gen.setup();
    for (int repeat_round = 0; repeat_round < 4; repeat_round++)
      foreach (offsets[i]) walk_end_round(gen, number++, offsets[i], store);
    // The response-cycle case gets more rounds than the cycles around it
    for (int i = 0; i < 6; i++) walk_end_round(gen, number++, 0, store);
    pause(gen);
    void'(gen.addi(16, 16, 1));
    start_review(gen);
    run_review(150000);
    report_review(name);
    expect_case("E2 in the walk response cycle", 8);
    foreach (offsets[i])
      if (offsets[i] != 0) expect_case($sformatf("E2 at response%s", signed_text(offsets[i])), 1);
    expect_at_least("rounds finished", review_checked.exists("uop completed after a walk of its page") ?
                    review_checked["uop completed after a walk of its page"] : 0, number);
    finish_counters();
  endtask

  function void plan_walk_end();
    wd_tb_uop producer = review_uop(review_round.producer);
    longint   issue_at;

    // The base producer is held until the walk is known to be in flight
    if (producer != null && producer.d_cycle == cycle && !review_round.planned) begin
      producer.wb_at = HOLD_CYCLE;
      producer.exec_cycle = HOLD_CYCLE;
    end
    if (review_round.planned || review_round.walk_request < 0 || producer == null) return;

    // The base arrives in cycle issue_at and the uop issues in that cycle,
    // so its E2 is issue_at + 1
    issue_at = review_round.walk_request + 6;
    producer.wb_at = issue_at;
    producer.exec_cycle = issue_at;
    ptw.respond_at = issue_at + 1 - longint'(review_round.offset);
    review_round.planned = 1;
  endfunction

  function void watch_walk_end();
    wd_tb_review_round r = review_round;
    wd_tb_uop          target = review_uop(r.target);
    if (vif.lsu_ptw_req.valid && vif.ptw_lsu_req_ready) begin
      if (vif.lsu_ptw_req.vpn == r.walk_page && r.walk_request < 0) r.walk_request = cycle;
      if (vif.lsu_ptw_req.vpn == r.target_page && r.walk_response >= 0 && r.target_walk < 0)
        r.target_walk = cycle;
    end
    if (vif.ptw_lsu_rsp.valid) begin
      if (r.walk_request >= 0 && r.walk_response < 0) r.walk_response = cycle;
      else if (r.target_walk >= 0 && r.target_walk_response < 0) r.target_walk_response = cycle;
    end
    if (target == null || target.squashed) return;
    if (r.target_issue < 0) begin
      if (review_store && core.store_port == target && vif.core_lsu_st_issue.valid &&
          vif.lsu_core_st_issue_ready)
        r.target_issue = cycle;
      foreach (core.load_port[p])
        if (!review_store && core.load_port[p] == target && vif.core_lsu_ld_issue[p].valid &&
            vif.lsu_core_ld_issue_ready[p])
          r.target_issue = cycle;
    end
    if (r.target_done < 0 && review_store && vif.lsu_core_st_done.valid &&
        int'(vif.lsu_core_st_done.rob_tag) == int'(target.dec.rob_tag))
      r.target_done = cycle;
    foreach (vif.lsu_core_result[p])
      if (r.target_done < 0 && !review_store && vif.lsu_core_result[p].valid &&
          int'(vif.lsu_core_result[p].rob_tag) == int'(target.dec.rob_tag))
        r.target_done = cycle;
  endfunction

  // The uop of a round must complete, and only after a walk of its own page
  // answered, because nothing else brings that page into the DTLB
  function void finish_walk_end(wd_tb_review_round r);
    wd_tb_uop target = review_uop(r.target);
    string    what = review_store ? "store" : "load";
    longint   place;
    if (r.walk_request < 0 || r.walk_response < 0 || r.target_issue < 0) begin
      log.error("test", $sformatf("round %0d: walk %0d answered %0d, %s issue %0d", r.number,
                                  r.walk_request, r.walk_response, what, r.target_issue));
      return;
    end
    place = r.target_issue + 1 - r.walk_response;
    if (place == 0) review_hit("E2 in the walk response cycle");
    else review_hit($sformatf("E2 at response%s", signed_text(place)));
    if (core.verbose)
      log.info("review", $sformatf("round %0d: walk %0d-%0d, %s issue %0d, own walk %0d-%0d, done %0d",
                                   r.number, r.walk_request, r.walk_response, what,
                                   r.target_issue, r.target_walk, r.target_walk_response,
                                   r.target_done));
    if (target == null || !target.committed) begin
      log.error("review", $sformatf("round %0d: %s with E2 at response%s not committed at the round's end: %s",
                                    r.number, what, signed_text(place),
                                    target == null ? "not decoded" : target.describe()));
      return;
    end
    if (r.target_done < 0 || r.target_walk_response < 0 || r.target_done <= r.target_walk_response) begin
      log.error("review", $sformatf("round %0d: %s completed in cycle %0d, walk of its page %0d answered %0d: %s",
                                    r.number, what, r.target_done, r.target_walk,
                                    r.target_walk_response, target.describe()));
      return;
    end
    review_count("uop completed after a walk of its page");
  endfunction

  // ==========================================================================
  // C3: line-crossing load beyond the first eight places
  // ==========================================================================

  // Ten older loads of another line wait behind a held uop, so the crossing
  // load is ten places from the head. Its first part reads a warm line and
  // its second part a cold one. An invalidation of the first line, placed
  // from one to ten cycles after the crossing load issues, meets its
  // performed first part and a younger performed load of the same line. No
  // other load is met, so from the cycle after the snoop answer is first
  // offered, and from the first cycle the crossing load is shown, the
  // replay port must show exactly the crossing load until the flush from it
  // (Interface Specification, section 3.5). The round is the review case when the
  // invalidation was accepted after the first part's E4 and answered no
  // later than the cycle after the second part's E4.
  function void cross_round(wd_tb_gen gen, int number, int offset);
    wd_tb_review_round r;
    logic [63:0]       first = CROSS_AREA + 64'(256 * number);
    pause(gen);
    void'(gen.load_address(20, first));
    void'(gen.load(16, 20, 8));
    void'(gen.load(17, 20, 128));
    pause(gen);
    r = new_review_round(number, offset);
    r.first_line = line_of(first);
    r.second_line = line_of(first + 64);
    r.producer = hold_commit(gen, 70);
    void'(slow_copy(gen, 21, 20, 6));
    for (int i = 0; i < OLDER_LOADS; i++)
      void'(gen.load(16 + i % 4, 21, 128 + 8 * (i % 8)));
    void'(slow_copy(gen, 22, 20, 20));
    r.target = gen.load(18, 22, 60);
    r.younger = gen.load(19, 21, 0);
  endfunction

  task test_review_ninth_cross();
    wd_tb_gen gen = new("review_ninth_cross");
    int       number = 0;
    watchdog = 300000;
    gen.setup();
    for (logic [63:0] page = CROSS_AREA; page < CROSS_AREA + 64'h4000; page += 4096)
      seed_page(gen, page);
    for (int repeat_round = 0; repeat_round < 4; repeat_round++)
      for (int offset = 1; offset <= 10; offset++) cross_round(gen, number++, offset);
    pause(gen);
    void'(gen.addi(16, 16, 1));
    start_review(gen);
    core.strict_replay = 1;
    run_review(250000);
    report_review("review_ninth_cross");
    expect_case("second part missed in E4 while marked, 8 or more places from the head", 4);
    expect_at_least("cycles the replay port was checked",
                    review_checked.exists("replay port shows the crossing load") ?
                    review_checked["replay port shows the crossing load"] : 0, 40);
    finish_counters();
  endtask

  function void plan_cross();
    wd_tb_uop target = review_round.first_target;
    if (review_round.planned || target == null || !target.issued) return;
    review_round.target_issue = target.issue_cycle;
    review_round.snoop_due = target.issue_cycle + longint'(review_round.offset);
    core.snoop_due.push_back(review_round.snoop_due);
    core.snoop_due_line.push_back(review_round.first_line);
    core.snoop_due_down.push_back(0);
    review_round.planned = 1;
  endfunction

  function void watch_cross();
    wd_tb_review_round r = review_round;
    wd_tb_uop          target = r.first_target;
    wd_replay_t        rep = vif.lsu_core_replay;
    wd_tb_uop          shown;
    bit                late = 0;
    bit                other_issue = 0;

    if (target == null) return;
    if (target.squashed && r.target_squash < 0) r.target_squash = target.squash_cycle;

    // Other issues next to the crossing load's, reissues and the second
    // line's miss
    foreach (vif.core_lsu_ld_issue[p])
      if (vif.core_lsu_ld_issue[p].valid && vif.lsu_core_ld_issue_ready[p]) begin
        if (core.load_port[p] == target && r.target_issue < 0) r.target_issue = cycle;
        else if (core.load_port[p] != target) other_issue = 1;
      end
    if (r.target_issue == cycle) r.alone = !other_issue && r.other_issue < cycle - 1;
    else if (r.target_issue == cycle - 1 && other_issue) r.alone = 0;
    if (other_issue) r.other_issue = cycle;
    if (r.target_issue >= 0 && cycle > r.target_issue && r.second_miss < 0)
      foreach (vif.lsu_core_ld_issue_ready[p])
        if (!vif.lsu_core_ld_issue_ready[p]) r.ready_low.push_back(cycle);
    if (vif.lsu_l2_req.valid && vif.l2_lsu_req_ready && vif.lsu_l2_req.addr[43:6] == r.second_line &&
        r.second_miss < 0)
      r.second_miss = cycle;
    if (r.target_issue >= 0 && r.second_miss < 0) begin
      int older = 0;
      foreach (core.rob[i]) if (core.rob[i].is_load() && core.rob[i].seq < target.seq) older++;
      r.older_at[cycle] = older;
    end

    // Invalidation of the first line
    if (vif.l2_lsu_snp.valid && vif.lsu_l2_snp_ready && vif.l2_lsu_snp.line == r.first_line &&
        vif.l2_lsu_snp.op == SNP_INV && r.snoop_accepted < 0) begin
      r.snoop_accepted = cycle;
      r.strict = r.target_issue >= 0 && cycle >= r.target_issue + 3 && r.alone;
    end
    if (r.snoop_accepted >= 0 && r.snoop_offered < 0 && vif.lsu_l2_srsp.valid &&
        vif.lsu_l2_srsp.op inside {SRSP_ACK, SRSP_ACK_DATA} && vif.lsu_l2_srsp.line == r.first_line) begin
      r.snoop_offered = cycle;
      if (r.strict && r.must_show_from < 0) r.must_show_from = cycle + 1;
    end

    // Replay port, until the squash or commit of the crossing load. Before
    // the first part performs, the invalidation may leave it unmarked, and
    // then the younger load is the oldest marked one.
    if (r.snoop_accepted < 0 || target.committed || target.squashed && target.squash_cycle < cycle) return;
    foreach (core.squashed_now[i]) if (core.squashed_now[i] == target) late = 1;
    if (late) return;
    shown = rep.valid ? core.find_live(int'(rep.rob_tag)) : null;
    if (rep.valid && shown == target && r.first_shown < 0) begin
      r.first_shown = cycle;
      if (r.must_show_from < 0) r.must_show_from = cycle;
    end
    if (rep.valid && shown != target && (r.strict || shown != r.first_younger)) begin
      string who = shown == null ? $sformatf("tag %0d, no live load", rep.rob_tag) :
                   shown == r.first_younger ? "the younger load of the same line" : shown.describe();
      log.error("replay", $sformatf("round %0d: cycle %0d shows %s, while the oldest marked load is the crossing load %s (invalidation accepted %0d, answered %0d)",
                                    r.number, cycle, who, target.describe(), r.snoop_accepted,
                                    r.snoop_offered));
    end
    if (r.must_show_from >= 0 && cycle >= r.must_show_from) begin
      review_count("replay port shows the crossing load");
      r.shown_cycles++;
      if (!rep.valid)
        log.error("replay", $sformatf("round %0d: no replay in cycle %0d, while the crossing load %s is marked (shown from %0d, invalidation accepted %0d, answered %0d)",
                                      r.number, cycle, target.describe(), r.first_shown,
                                      r.snoop_accepted, r.snoop_offered));
    end
  endfunction

  // The second part's E4 is three cycles after its reissue, the last cycle
  // before the second line's miss in which a load port was not ready
  function void finish_cross(wd_tb_review_round r);
    longint second_e4 = -1;
    if (!r.planned || r.snoop_accepted < 0) begin
      log.error("test", $sformatf("round %0d: crossing load issue %0d, invalidation due %0d, accepted %0d",
                                  r.number, r.target_issue, r.snoop_due, r.snoop_accepted));
      return;
    end
    foreach (r.ready_low[i]) if (r.ready_low[i] + 3 < r.second_miss) second_e4 = r.ready_low[i] + 3;
    r.older_live = r.older_at.exists(second_e4) ? r.older_at[second_e4] : 0;
    if (core.verbose)
      log.info("review", $sformatf("round %0d offset %0d: issue %0d alone %0d, reissues %p, second miss %0d, E4 %0d, snoop %0d-%0d, shown %0d, checked from %0d for %0d cycles, squash %0d, older %0d",
                                   r.number, r.offset, r.target_issue, r.alone, r.ready_low,
                                   r.second_miss, second_e4, r.snoop_accepted, r.snoop_offered,
                                   r.first_shown, r.must_show_from, r.shown_cycles,
                                   r.target_squash, r.older_live));
    if (r.strict && r.first_shown < 0)
      log.error("replay", $sformatf("round %0d: crossing load performed before the invalidation accepted in %0d and never shown",
                                    r.number, r.snoop_accepted));
    if (r.strict && r.target_squash < 0)
      log.error("replay", $sformatf("round %0d: crossing load met by the invalidation accepted in %0d never flushed",
                                    r.number, r.snoop_accepted));
    if (r.strict && second_e4 >= 0 && r.snoop_offered >= 0 &&
        r.snoop_offered <= second_e4 + 1 && r.older_live >= 8)
      review_hit("second part missed in E4 while marked, 8 or more places from the head");
    else if (r.strict) review_hit("invalidation after the first part, outside the second part's E4");
    else review_hit("invalidation before the first part performed, or a load issued next to it");
  endfunction

endclass
