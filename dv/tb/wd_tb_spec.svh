// ============================================================================
// wd_tb_spec.svh  Settled points of the Interface Specification
// ============================================================================

class wd_tb_spec extends wd_tb_snoopgap;

  // Two virtual pages of one frame, and a third page on the next frame
  localparam logic [63:0] ALIAS_A  = 64'h0000_0000_a300_0000;
  localparam logic [63:0] ALIAS_B  = 64'h0000_0000_a300_4000;
  localparam logic [63:0] ALIAS_C  = 64'h0000_0000_a300_8000;
  localparam logic [63:0] ALIAS_PA = 64'h0000_0000_0530_0000;

  localparam logic [63:0] CROSS_STORES = wd_tb_ptw::RAM_VA + 64'h0009_0000;
  localparam logic [63:0] WALK_PAGES   = wd_tb_ptw::RAM_VA + 64'h000d_0000;

  // Port events of a run
  longint      spec_done[$];
  longint      spec_walk_accept[$];
  longint      spec_walk_response[$];
  logic [35:0] spec_walk_vpn[$];
  bit          spec_oldest_valid;
  logic [7:0]  spec_oldest_tag;
  int          spec_wb_at_commit;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "spec_lr_claim":          test_lr_claim();
      "spec_lr_alias":          test_lr_alias();
      "spec_link_elim":         test_link_elim();
      "spec_holdoff_bounds":    test_holdoff_bounds();
      "spec_nc_cross":          nc_shapes(name, 0);
      "spec_nc_misaligned":     nc_shapes(name, 1);
      "spec_walk_first":        test_walk_first();
      "spec_wb_commit":         test_wb_commit();
      "spec_cross_store_snoop": test_cross_store_snoop();
      "spec_overflow_cycle":    test_overflow_cycle();
      "spec_bare_high":         test_bare_high();
      "flush_commit_same_cycle": test_flush_commit_same_cycle();
      "holdoff_same_group":     test_holdoff_same_group();
      "spec_squashed_walk":     test_squashed_walk();
      "spec_squash_reservation": test_squash_reservation();
      default:                  super.dispatch(name);
    endcase
  endtask

  // ==========================================================================
  // Port monitor
  // ==========================================================================

  virtual function void observe();
    super.observe();
    if (vif.lsu_core_sfence_done) spec_done.push_back(cycle);
    if (vif.lsu_ptw_req.valid && vif.ptw_lsu_req_ready) begin
      spec_walk_accept.push_back(cycle);
      spec_walk_vpn.push_back(vif.lsu_ptw_req.vpn);
    end
    if (vif.ptw_lsu_rsp.valid) spec_walk_response.push_back(cycle);

    // A writeback of the uop that was oldest and is gone after this cycle's
    // commits was presented in its commit cycle
    foreach (vif.core_lsu_wb[i])
      if (vif.core_lsu_wb[i].valid && spec_oldest_valid && vif.core_lsu_wb[i].rob_tag == spec_oldest_tag &&
          (!vif.core_lsu_commit.oldest_valid || vif.core_lsu_commit.oldest_tag != spec_oldest_tag))
        spec_wb_at_commit++;
    if (!vif.core_lsu_flush.valid) begin
      spec_oldest_valid = vif.core_lsu_commit.oldest_valid;
      spec_oldest_tag = vif.core_lsu_commit.oldest_tag;
    end else spec_oldest_valid = 0;
  endfunction

  // First live decode of a trace record
  function wd_tb_uop first_decode(int index);
    foreach (rule_decoded[i])
      if (!rule_decoded[i].wrong_path && rule_decoded[i].index == index && rule_decoded[i].d_cycle >= 0)
        return rule_decoded[i];
    return null;
  endfunction

  // ==========================================================================
  // Loads of the word of an older LR in flight
  // ==========================================================================

  // With the disambiguator an LR counts as a load for the claim conditions
  // (section 5.2), and without it an LR in flight is a store in flight. Each
  // round holds commit on a slow uop, so the LR waits for its start while
  // two younger loads of its line, one of its own word, are decided at D+4.
  // In every fourth round the LR's base is late, so the LR is unresolved
  // when the loads are decided, and in another a snoop invalidates the line
  // after the loads have read it, so the core model requires their replay.
  task test_lr_claim();
    wd_tb_gen gen = new("spec_lr_claim");
    int       targets[$];
    int       snooped = 0;
    int       claimed = 0;
    int       decided = 0;
    watchdog = 400000;
    gen.setup();

    for (int round = 0; round < 16; round++) begin
      int          base = track_all && round % 2 == 1 ? 20 : 8;
      int          size = round % 8 < 4 ? 3 : 2;
      bit          late = round % 4 == 3;
      logic [63:0] line = wd_tb_gen::HEAP + 64'h1000 + 64'(64 * round);
      int          entry;

      // Base, page and line warm in the micro-TLB and the cache
      pause(gen);
      void'(gen.load_address(base, line));
      for (int pass = 0; pass < 2; pass++) begin
        pause(gen);
        void'(gen.load(16, base, 16));
      end

      pause(gen);
      void'(hold_commit(gen, 40));
      if (late) begin
        void'(slow_copy(gen, 26, base, 14));
        void'(gen.lr(22, 26, size));
      end else void'(gen.lr(22, base, size));
      targets.push_back(gen.load(23, base, 0, size));
      entry = gen.load(24, base, 8);
      targets.push_back(entry);
      if (round % 4 == 1) begin
        snoop_after(gen, entry, line, 12);
        snooped++;
      end
    end
    pause(gen);
    void'(gen.load(12, 2, -8));

    begin_rules(gen);
    run_program(300000);

    foreach (targets[t]) begin
      wd_tb_uop uop = first_decode(targets[t]);
      if (uop == null || !uop.claim_seen) begin
        log.error("stimulus", $sformatf("record %0d has no claim decision", targets[t]));
        continue;
      end
      if (!uop.pred_valid || !uop.pred.res_certain) begin
        log.error("stimulus", $sformatf("load not resolved at T2: %s", uop.describe()));
        continue;
      end
      decided++;
      if (uop.claimed) claimed++;
      if (uop.claimed != fed)
        log.error("claim", $sformatf("load behind an LR in flight claimed %0d at D+4 %0d, expected %0d: %s",
                                     uop.claimed, uop.d_cycle + 4, fed, uop.describe()));
    end
    $display("measure: %0d loads behind an LR in flight decided, %0d claimed, %0d rounds snooped, %0d replays",
             decided, claimed, snooped, core.replays);
    expect_at_least("loads decided", decided, targets.size());
    if (fed) expect_at_least("replays", core.replays, snooped);
    finish_counters();
    if (!fed && longint'(counters["DROP_UNRESOLVED"]) < longint'(decided))
      log.error("counters", $sformatf("DROP_UNRESOLVED %0d, %0d loads dropped behind an LR in flight",
                                      counters["DROP_UNRESOLVED"], decided));
  endtask

  // ==========================================================================
  // The reservation is kept by physical line
  // ==========================================================================

  // Pages A and B map to one frame and page C to the next one. An SC through
  // B succeeds after an LR through A of the same physical line, and an SC
  // to the same page offset of C, or to another line, fails.
  task test_lr_alias();
    wd_tb_gen gen = new("spec_lr_alias");
    int       successes = 0;
    int       failures = 0;
    watchdog = 400000;
    gen.setup();
    gen.vmap = new();
    gen.vmap.set(leaf(ALIAS_A, PG_4K, ALIAS_PA, PTE_RWAD, 1, SATP_SV39));
    gen.vmap.set(leaf(ALIAS_B, PG_4K, ALIAS_PA, PTE_RWAD, 1, SATP_SV39));
    gen.vmap.set(leaf(ALIAS_C, PG_4K, ALIAS_PA + 64'h1000, PTE_RWAD, 1, SATP_SV39));
    wd_tb_ptw::live = gen.vmap.copy();
    seed(gen, ALIAS_A, 4096);
    seed(gen, ALIAS_C, 4096);
    data_registers(gen);

    for (int round = 0; round < 16; round++) begin
      logic [63:0] offset = 64'(128 * round);
      int          kind = round % 4;
      int          size = round % 8 < 4 ? 3 : 2;
      int          entry;
      void'(gen.load_address(20, ALIAS_A + offset));
      void'(gen.load_address(21, ALIAS_B + offset));
      void'(gen.load_address(24, ALIAS_C + offset));
      void'(gen.addi(25, 20, 64));
      void'(gen.addi(26, 21, 8));
      case (kind)
        0: begin
          void'(gen.lr(10, 20, size));
          entry = gen.sc(11, 21, 22, size);
        end
        1: begin
          void'(gen.lr(10, 21, size));
          entry = gen.sc(11, 20, 23, size);
        end
        2: begin
          void'(gen.lr(10, 20, size));
          entry = gen.sc(11, 24, 22, size);
        end
        default: begin
          void'(gen.lr(10, 26, size));
          entry = gen.sc(11, 25, 23, size);
        end
      endcase
      if (gen.trace.insns[entry].rd_value == 0) successes++;
      else failures++;
      void'(gen.load(12, 20, 0));
      void'(gen.load(13, 21, 0));
      void'(gen.load(14, 24, 0));
    end
    void'(gen.load(12, 2, -8));

    run_gen(gen, 300000);
    $display("measure: %0d SC expected to succeed through an alias, %0d to fail", successes, failures);
    expect_at_least("SC successes planned", successes, 8);
    expect_at_least("SC failures planned", failures, 8);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    finish_counters();
  endtask

  // ==========================================================================
  // Elimination of a link writes rd only
  // ==========================================================================

  // jal and jalr with a link register are OP_AUIPC uops with the branch flag.
  // Their link value is given at D+2, and the jump still executes: a jalr
  // mispredicted in every other round recovers to its own checkpoint, which
  // holds the link, so an addi of ra after the recovery is eliminated with
  // the link value plus its immediate.
  task test_link_elim();
    wd_tb_gen gen = new("spec_link_elim");
    int       links[$];
    int       mispredicted = 0;
    int       eliminated = 0;
    watchdog = 300000;
    gen.setup();
    void'(gen.load_address(5, wd_tb_gen::HEAP));

    for (int round = 0; round < 16; round++) begin
      int entry;
      if (round % 2 == 0) entry = gen.call_link();
      else entry = gen.emit("jump", "jalr", 1, 5, 0, 0, 3, 1, gen.pc + 4);
      links.push_back(entry);
      if (round % 4 == 1) begin
        wd_tb_gen wrong = new("wrong");
        wrong.regs = gen.regs;
        wrong.pc = gen.pc + 64'h100;
        void'(wrong.addi(1, 1, 100));
        void'(wrong.addi(10, 1, 16));
        void'(wrong.load(11, 2, -16));
        gen.trace.wrong_path[entry] = wrong.trace.insns;
        gen.trace.mispredict[entry] = 0;
        gen.trace.insns[entry].wb_delay = 8;
        mispredicted++;
      end
      void'(gen.addi(10, 1, 16));
      void'(gen.addi(11, 10, -4));
      void'(gen.load(12, 2, -8 - 8 * (round % 4)));
    end

    begin_rules(gen);
    run_program(200000);

    foreach (links[k]) begin
      wd_tb_uop uop = first_decode(links[k]);
      if (uop == null) begin
        log.error("stimulus", $sformatf("link record %0d not decoded", links[k]));
        continue;
      end
      if (uop.dec.op != OP_AUIPC || !uop.dec.branch && uop.insn.op == "jalr")
        log.error("stimulus", $sformatf("link uop not an OP_AUIPC branch: %s", uop.describe()));
      if (!uop.eliminated) continue;
      eliminated++;
      if (uop.elim_value !== uop.insn.pc + 64'd4)
        log.error("elim", $sformatf("link eliminated with %h, expected %h: %s", uop.elim_value,
                                    uop.insn.pc + 64'd4, uop.describe()));
    end
    $display("measure: %0d links, %0d eliminated, %0d jalr mispredicted, %0d recoveries",
             links.size(), eliminated, mispredicted, rule_recoveries.size());
    // Without tracking of all registers a link may be eliminated, but need not be
    if (track_all) expect_at_least("links eliminated", eliminated, links.size());
    expect_at_least("recoveries of eliminated jalr", rule_recoveries.size(), mispredicted);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    finish_counters();
  endtask

  // ==========================================================================
  // Bounds of the sfence.vma hold-off
  // ==========================================================================

  // Single-uop groups decode in consecutive cycles around an sfence.vma, so
  // that older loads are decided at D+4 in each cycle from four before the
  // sfence's decode to four after it. The core keeps decoding while the
  // request is open, so younger loads are decided in each cycle around
  // done. In every third round the sfence sits on a mispredicted path, and
  // the loads decoded after the recovery are decided from R+5 on.
  task test_holdoff_bounds();
    wd_tb_gen gen = new("spec_holdoff_bounds");
    longint   offsets[$] = '{-8, -520, -1032, -1544};
    int       sfences[$];
    int       branches[$];
    int       firsts[$];
    int       lasts[$];
    int       start_claims[int];
    int       start_seen[int];
    int       end_claims[int];
    int       end_seen[int];
    int       after_claims = 0;
    int       after_seen = 0;
    watchdog = 600000;
    gen.setup();
    void'(gen.load_address(19, WALK_PAGES));
    warm(gen, 2, offsets);

    for (int round = 0; round < 12; round++) begin
      bit squashed = round % 3 == 2;
      pause(gen);
      warm(gen, 2, offsets);
      pause(gen);
      firsts.push_back(gen.trace.insns.size());
      group_from(gen, gen.trace.insns.size(), 1);
      void'(hold_commit(gen, 70));
      for (int i = 0; i < 6; i++) begin
        group_from(gen, gen.trace.insns.size(), 1);
        void'(gen.load(12 + i % 4, 2, -8 - 8 * i));
      end
      // Every other round shifts the younger loads by one cycle against done
      if (round % 2 == 1) begin
        group_from(gen, gen.trace.insns.size(), 1);
        void'(gen.addi(16, 16, 1));
      end
      group_from(gen, gen.trace.insns.size(), 1);
      if (squashed) begin
        wd_tb_gen wrong = new("wrong");
        int       branch = gen.branch();
        wrong.regs = gen.regs;
        wrong.pc = gen.pc + 64'h200;
        void'(sfence_vma(wrong, 19, 0));
        for (int i = 0; i < 4; i++) void'(wrong.load(12, 2, -16 - 8 * i));
        gen.trace.wrong_path[branch] = wrong.trace.insns;
        gen.trace.mispredict[branch] = 0;
        gen.trace.insns[branch].wb_delay = 12;
        branches.push_back(branch);
        sfences.push_back(-1);
      end else begin
        sfences.push_back(sfence_vma(gen, 19, 0));
        branches.push_back(-1);
      end
      // Younger loads, one a cycle, that are decided across done
      for (int i = 0; i < 100; i++) begin
        group_from(gen, gen.trace.insns.size(), 1);
        if (i % 2 == 0) void'(gen.load(12 + i % 4, 2, -8 - 8 * (i % 8)));
        else void'(gen.addi(16, 16, 1));
      end
      lasts.push_back(gen.trace.insns.size());
    end
    pause(gen);
    void'(gen.load(12, 2, -8));

    begin_rules(gen);
    core.decode_in_sfence = 1;
    run_program(400000);

    foreach (firsts[r]) begin
      wd_tb_uop anchor;
      longint   start_at;
      longint   end_at = -1;
      if (sfences[r] >= 0) anchor = first_decode(sfences[r]);
      else anchor = first_decode(branches[r]);
      if (anchor == null) begin
        log.error("stimulus", $sformatf("round %0d: sfence or branch not decoded", r));
        continue;
      end
      start_at = anchor.d_cycle + (sfences[r] >= 0 ? 0 : 1);
      // End: the done cycle, or the recovery that squashes the sfence
      if (sfences[r] >= 0) begin
        foreach (spec_done[k]) if (end_at < 0 && spec_done[k] > start_at) end_at = spec_done[k];
      end else begin
        foreach (rule_recoveries[k]) if (end_at < 0 && rule_recoveries[k] > start_at) end_at = rule_recoveries[k];
      end
      if (end_at < 0) begin
        log.error("stimulus", $sformatf("round %0d: no done or recovery after cycle %0d", r, start_at));
        continue;
      end
      $display("measure: round %0d: %s decoded in %0d, %s in %0d", r, sfences[r] >= 0 ? "sfence" : "wrong-path sfence",
               start_at, sfences[r] >= 0 ? "done" : "recovery", end_at);
      foreach (rule_decoded[i]) begin
        wd_tb_uop uop = rule_decoded[i];
        longint   d4 = uop.d_cycle + 4;
        if (uop.wrong_path || !uop.is_load() || uop.index < firsts[r] || uop.index >= lasts[r]) continue;
        if (!uop.claim_seen || !uop.pred_valid || !uop.pred.res_certain) continue;
        if (d4 >= start_at - 3 && d4 <= start_at + 3) begin
          int at = int'(d4 - start_at);
          start_seen[at]++;
          if (uop.claimed) start_claims[at]++;
          if (uop.claimed != (d4 <= start_at))
            log.error("holdoff", $sformatf("round %0d: load decided at D+4 %0d, %0d cycles from the decode of the OP_TLBSYS uop, claimed %0d: %s",
                                           r, d4, at, uop.claimed, uop.describe()));
        end
        if (sfences[r] >= 0 && d4 >= end_at - 3 && d4 <= end_at + 3) begin
          int at = int'(d4 - end_at);
          end_seen[at]++;
          if (uop.claimed) end_claims[at]++;
          if (uop.claimed != (d4 > end_at))
            log.error("holdoff", $sformatf("round %0d: load decided at D+4 %0d, %0d cycles from done, claimed %0d: %s",
                                           r, d4, at, uop.claimed, uop.describe()));
        end
        if (d4 > end_at + 3 && d4 <= end_at + 12) begin
          after_seen++;
          if (uop.claimed) after_claims++;
          else if (track_all && stack_cache && fed)
            log.error("holdoff", $sformatf("round %0d: load decided at D+4 %0d after the hold-off ended in %0d not claimed: %s",
                                           r, d4, end_at, uop.describe()));
        end
      end
    end
    for (int at = -3; at <= 3; at++)
      $display("measure: hold-off start %0d: %0d of %0d claimed; end %0d: %0d of %0d claimed", at,
               start_claims.exists(at) ? start_claims[at] : 0, start_seen.exists(at) ? start_seen[at] : 0,
               at, end_claims.exists(at) ? end_claims[at] : 0, end_seen.exists(at) ? end_seen[at] : 0);
    $display("measure: after the hold-off: %0d of %0d claimed", after_claims, after_seen);
    for (int at = -1; at <= 1; at++)
      expect_at_least($sformatf("loads decided %0d cycles from the sfence decode", at),
                      start_seen.exists(at) ? start_seen[at] : 0, 4);
    for (int at = -1; at <= 0; at++)
      expect_at_least($sformatf("loads decided %0d cycles from done", at),
                      end_seen.exists(at) ? end_seen[at] : 0, 2);
    expect_at_least("loads decided after the hold-off", after_seen, 8);
    finish_counters();
  endtask

  // ==========================================================================
  // Non-cacheable loads that are not naturally aligned
  // ==========================================================================

  // Device memory is read only by single, naturally aligned accesses, so a
  // non-cacheable load that crosses a line, or that is misaligned inside one,
  // raises a load access fault. Both shapes run through a KNOWN base and
  // through a late one, between aligned loads of every size.
  task nc_shapes(string name, bit inside_line);
    wd_tb_gen    gen = new(name);
    logic [63:0] io = wd_tb_ptw::IO_VA + 64'h600;
    int          faults = 0;
    watchdog = 400000;
    gen.setup();
    for (logic [63:0] a = wd_tb_ptw::IO_VA; a < wd_tb_ptw::IO_VA + 64'h1000; a += 8) begin
      logic [63:0] value = {32'($urandom()), 32'($urandom())};
      gen.memory.write_word(a, value);
      gen.trace.initial_memory.write_word(a, value);
    end
    void'(gen.load_address(20, io));

    for (int late = 0; late < 2; late++) begin
      int base = late ? 21 : 20;
      int shift = 256 * late;
      for (int size = 0; size < 4; size++) begin
        if (late) void'(slow_copy(gen, 21, 20, 6));
        void'(gen.load(14, base, shift + 8 * size, size, size % 2));
      end
      for (int size = 1; size < 4; size++)
        for (int offset = 1; offset < (1 << size); offset++) begin
          int place = inside_line ? shift + 64 + 8 * size + offset : shift + 128 + 64 * size - offset;
          if (late) void'(slow_copy(gen, 21, 20, 6));
          void'(gen.load_fault(15, base, place, 5, size));
          faults++;
        end
      void'(gen.load(17, 20, 8));
    end
    void'(gen.load(12, 2, -8));

    run_checked(gen);
    $display("measure: %0d non-cacheable loads expected to fault, %0d exceptions checked", faults,
             core.exceptions_checked);
    expect_at_least("loads checked", core.loads_checked, 10);
    finish_counters();
  endtask

  // ==========================================================================
  // Walk response in the cycle after the request transfer
  // ==========================================================================

  // The walker answers every walk in the cycle after it accepts it, and is
  // ready whenever no walk is open. Loads and stores touch sixteen pages
  // never walked before, through KNOWN and late bases, with page faults in
  // between.
  task test_walk_first();
    wd_tb_gen gen = new("spec_walk_first");
    int       next = 0;
    watchdog = 400000;
    gen.setup();
    data_registers(gen);
    for (int page = 0; page < 16; page++) seed_page(gen, WALK_PAGES + 64'(4096 * page));

    for (int page = 0; page < 16; page++) begin
      logic [63:0] address = WALK_PAGES + 64'(4096 * page) + 64'(8 * page);
      void'(gen.load_address(20, address));
      if (page % 2 == 1) begin
        void'(slow_copy(gen, 21, 20, 4));
        void'(gen.load(10, 21, 0));
        void'(gen.store(22, 21, 8));
      end else begin
        void'(gen.store(22, 20, 8));
        void'(gen.load(10, 20, 0));
      end
      void'(gen.load(11, 20, 8));
      if (page % 4 == 3) begin
        void'(gen.load_address(24, wd_tb_ptw::FAULT_VA + 64'h40));
        void'(gen.load_fault(12, 24, 0, 13));
        void'(gen.load_address(24, wd_tb_ptw::FAULT_VA + 64'(6 * 4096) + 64'h40));
        void'(gen.load_fault(13, 24, 0, 5));
      end
    end
    void'(gen.load(12, 2, -8));

    start_block();
    busy_system(0);
    ptw.min_latency = 1;
    ptw.max_latency = 1;
    ptw.ready_percent = 100;
    load_program(gen.trace);
    run_program(300000);

    foreach (spec_walk_accept[i]) begin
      while (next < spec_walk_response.size() && spec_walk_response[next] <= spec_walk_accept[i]) next++;
      if (next >= spec_walk_response.size() || spec_walk_response[next] != spec_walk_accept[i] + 1)
        log.error("ptw", $sformatf("walk accepted in %0d not answered in the next cycle", spec_walk_accept[i]));
    end
    $display("measure: %0d walks, each answered in the cycle after its request; %0d exceptions checked",
             spec_walk_accept.size(), core.exceptions_checked);
    expect_at_least("walks", spec_walk_accept.size(), 18);
    expect_at_least("exceptions checked", core.exceptions_checked, 8);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size() - 8);
    finish_counters();
  endtask

  // ==========================================================================
  // Walk of a squashed load
  // ==========================================================================

  // A wrong-path load misses the DTLB on a page never walked and starts a
  // walk, and a slow source holds its branch, so the walk ends before the
  // recovery. The walk installs its entry as for a live load (Interface
  // Specification, section 6.2), so the load of that page on the correct
  // path, decoded after the recovery, starts no second walk of it.
  task test_squashed_walk();
    wd_tb_gen    gen = new("spec_squashed_walk");
    logic [63:0] pages[$];
    int          later[$];
    int          reached = 0;
    watchdog = 400000;
    gen.setup();
    data_registers(gen);

    for (int round = 0; round < 12; round++) begin
      wd_tb_gen    wrong = new("wrong");
      logic [63:0] page = cold_page(round);
      int          branch;
      seed_page(gen, page);
      pages.push_back(page);

      pause(gen);
      void'(gen.load_address(20, page));
      void'(slow_copy(gen, 10, 10, 60));
      branch = gen.branch();
      wrong.regs = gen.regs;
      wrong.pc = gen.pc;
      void'(wrong.load(18, 20, 8 * (round % 8)));
      void'(wrong.alu("add", 19, 18, 18));
      gen.trace.wrong_path[branch] = wrong.trace.insns;
      gen.trace.mispredict[branch] = 0;

      pause(gen);
      later.push_back(gen.load(16, 20, 64 + 8 * (round % 8)));
      void'(gen.alu("add", 17, 16, 16));
    end
    void'(gen.load(12, 2, -8));

    begin_rules(gen);
    ptw.min_latency = 4;
    ptw.max_latency = 12;
    run_program(300000);

    foreach (pages[round]) begin
      logic [35:0] vpn = 36'(pages[round] >> 12);
      wd_tb_uop    load = first_decode(later[round]);
      longint      first = -1;
      int          walks = 0;
      foreach (spec_walk_vpn[i])
        if (spec_walk_vpn[i] == vpn) begin
          if (first < 0) first = spec_walk_accept[i];
          walks++;
        end
      if (load == null) begin
        log.error("stimulus", $sformatf("round %0d: correct-path load never decoded", round));
        continue;
      end
      // Reached when the squashed load walked the page before the later load
      if (first < 0 || first >= load.d_cycle) continue;
      reached++;
      if (walks != 1)
        log.error("ptw", $sformatf("round %0d: page %h walked %0d times, first in %0d by a squashed load, so its entry was not installed: %s",
                                   round, pages[round], walks, first, load.describe()));
    end
    $display("measure: spec_squashed_walk: %0d of %0d rounds walked by a squashed load, %0d walks, %0d recoveries",
             reached, pages.size(), spec_walk_accept.size(), core.recoveries);
    expect_at_least("rounds walked by a squashed load", reached, 8);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size() - 4);
    finish_counters();
  endtask

  // ==========================================================================
  // Writeback in the commit cycle of its uop
  // ==========================================================================

  // The latest a writeback may be presented is the cycle its uop commits. A
  // slow copy of sp into s0 is the oldest uop, so the core commits it in the
  // cycle of its writeback. s0 must then be KNOWN: an addi of it decoded
  // after the commit is eliminated and a load through it is claimed.
  task test_wb_commit();
    wd_tb_gen gen = new("spec_wb_commit");
    int       checks[$];
    int       claimed = 0;
    int       eliminated = 0;
    longint   offsets[$] = '{-8, -16};
    watchdog = 300000;
    gen.setup();
    warm(gen, 2, offsets);

    for (int round = 0; round < 12; round++) begin
      pause(gen);
      void'(slow_copy(gen, 8, 2, 8 + round));
      void'(gen.addi(9, 8, -24));
      pause(gen);
      checks.push_back(gen.addi(18, 8, 16 * round));
      checks.push_back(gen.load(12, 8, -8 - 8 * (round % 2)));
      void'(gen.addi(8, 2, 0));
    end

    begin_rules(gen);
    core.commit_min = 1;
    run_program(200000);

    foreach (checks[k]) begin
      wd_tb_uop uop = first_decode(checks[k]);
      if (uop == null) begin
        log.error("stimulus", $sformatf("record %0d not decoded", checks[k]));
        continue;
      end
      if (uop.is_load()) begin
        if (uop.claimed) claimed++;
        else log.error("learn", $sformatf("load through s0 after its producer committed not claimed: %s",
                                          uop.describe()));
      end else if (track_all) begin
        if (uop.eliminated) eliminated++;
        else log.error("learn", $sformatf("addi of s0 after its producer committed not eliminated: %s",
                                          uop.describe()));
      end
    end
    $display("measure: %0d writebacks in the commit cycle of their uop; after them %0d addi eliminated, %0d loads claimed",
             spec_wb_at_commit, eliminated, claimed);
    expect_at_least("writebacks in the commit cycle", spec_wb_at_commit, 12);
    finish_counters();
  endtask

  // ==========================================================================
  // Snoops of the two lines of a line-crossing store
  // ==========================================================================

  // Each part of a misaligned store that crosses a line is written to its
  // own line. Snoops of both lines at spread delays answer, at each line,
  // with the bytes of the part written there or the bytes before the store,
  // and the L2 model checks every byte. Loads of the whole store after it
  // see both parts.
  task test_cross_store_snoop();
    wd_tb_gen gen = new("spec_cross_store_snoop");
    int       offsets[3] = '{'h3c, 'h3e, 'h3f};
    int       sizes[3] = '{3, 2, 1};
    watchdog = 400000;
    gen.setup();
    data_registers(gen);
    seed_page(gen, CROSS_STORES);
    void'(gen.load_address(20, CROSS_STORES));

    for (int round = 0; round < 24; round++) begin
      int          kind = round % 3;
      int          offset = 128 * (round % 16) + offsets[kind];
      logic [63:0] first = CROSS_STORES + 64'(offset);
      int          entry;
      // Both lines held before the store
      void'(gen.load(10, 20, offset - 8));
      void'(gen.load(11, 20, offset + 8));
      entry = gen.store(22 + round % 2, 20, offset, sizes[kind]);
      snoop_after(gen, entry, first, 4 + (round * 5) % 40, round % 4 == 3);
      entry = gen.addi(16, 16, 1);
      snoop_after(gen, entry, first + 64'h40, 6 + (round * 7) % 40, round % 4 == 2);
      void'(gen.load(12, 20, offset, sizes[kind]));
      if (round % 4 == 0) pause(gen);
    end
    void'(gen.load(12, 2, -8));

    run_gen(gen, 300000);
    $display("measure: %0d snoops answered, %0d lines of data checked", l2.snoops_answered, l2.lines_checked);
    expect_at_least("snoops answered", l2.snoops_answered, 48);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size());
    finish_counters();
  endtask

  // ==========================================================================
  // First cycle of a disambiguator overflow
  // ==========================================================================

  // 32 stores behind a long uop take every disambiguator entry. Four older
  // loads, an addi and one store decode one a cycle, so the loads are
  // decided at D+4 from one cycle before the decode of the overflowing store
  // to two after it. The overflow is a state of the D+4 cycle, so a younger
  // store drops older loads decided from the cycle after its decode on.
  task test_overflow_cycle();
    wd_tb_gen gen = new("spec_overflow_cycle");
    longint   offsets[$] = '{-8, -520, -1032, -1544};
    int       loads[$];
    int       stores[$];
    int       seen[int];
    int       claims[int];
    watchdog = 600000;
    gen.setup();
    warm(gen, 2, offsets);

    for (int round = 0; round < 8; round++) begin
      pause(gen);
      void'(hold_commit(gen, 150));
      for (int i = 0; i < 32; i++) void'(gen.store(10 + i % 6, 2, -1024 - 8 * i));
      for (int i = 0; i < 4; i++) begin
        group_from(gen, gen.trace.insns.size(), 1);
        loads.push_back(gen.load(12 + i, 2, -8 - 8 * i));
      end
      group_from(gen, gen.trace.insns.size(), 1);
      void'(gen.addi(16, 16, 1));
      group_from(gen, gen.trace.insns.size(), 1);
      stores.push_back(gen.store(10, 2, -1536));
      group_from(gen, gen.trace.insns.size(), 1);
      void'(gen.addi(16, 16, 1));
    end
    pause(gen);
    void'(gen.load(12, 2, -8));

    begin_rules(gen);
    run_program(300000);

    foreach (loads[k]) begin
      wd_tb_uop load = first_decode(loads[k]);
      wd_tb_uop store = first_decode(stores[k / 4]);
      int       at;
      if (load == null || store == null || !load.claim_seen || !load.pred_valid || !load.pred.res_certain) begin
        log.error("stimulus", $sformatf("record %0d: no claim decision of a resolved load", loads[k]));
        continue;
      end
      at = int'(load.d_cycle + 4 - store.d_cycle);
      seen[at]++;
      if (load.claimed) claims[at]++;
      if (fed && load.claimed != (at <= 0))
        log.error("fed", $sformatf("load decided at D+4 %0d, %0d cycles from the decode of the overflowing store, claimed %0d: %s",
                                   load.d_cycle + 4, at, load.claimed, load.describe()));
      if (!fed && load.claimed)
        log.error("fed", $sformatf("load claimed with stores in flight: %s", load.describe()));
    end
    for (int at = -2; at <= 3; at++)
      $display("measure: overflow %0d: %0d of %0d claimed", at, claims.exists(at) ? claims[at] : 0,
               seen.exists(at) ? seen[at] : 0);
    for (int at = -1; at <= 2; at++)
      expect_at_least($sformatf("loads decided %0d cycles from the overflowing store", at),
                      seen.exists(at) ? seen[at] : 0, 6);
    finish_counters();
    if (!fed) note_absent("FED");
  endtask

  // ==========================================================================
  // Address bits 63:44 without translation
  // ==========================================================================

  // In Bare mode, and with effective privilege M under Sv39, the physical
  // address is the virtual one, so an address with any of bits 63:44 set
  // lies outside the 44-bit physical space and raises an access fault. The
  // bases are loaded before translation is turned off and are KNOWN or late.
  task test_bare_high();
    wd_tb_gen    gen = new("spec_bare_high");
    logic [63:0] outside[3] = '{64'h0000_1000_0000_0040, 64'h8000_0000_8000_0080,
                                64'hffff_f000_0000_0100};
    int          faults = 0;
    watchdog = 400000;
    gen.setup();
    data_registers(gen);
    foreach (outside[i]) wide(gen, 20 + i, outside[i]);

    for (int regime = 0; regime < 2; regime++) begin
      void'(gen.load(10, 2, -8));
      if (regime == 0) void'(write_satp(gen, SATP_BARE, 0));
      else void'(write_status(gen, 64'h3));
      for (int i = 0; i < 3; i++) begin
        void'(gen.load_fault(10, 20 + i, 0, 5));
        void'(gen.load_fault(11, 20 + i, 8, 5, 2));
        void'(gen.store_fault(22, 20 + i, 16, 7));
        void'(slow_copy(gen, 25, 20 + i, 6));
        void'(gen.load_fault(12, 25, 24, 5, 1));
        void'(gen.store_fault(23, 25, 32, 7, 2));
        faults += 5;
      end
      if (regime == 0) void'(write_satp(gen, SATP_SV39, 1));
      else void'(write_status(gen, STATUS_S));
      void'(gen.load(10, 2, -8));
    end

    run_checked(gen);
    $display("measure: %0d accesses above the physical address space expected to fault", faults);
    expect_at_least("faults checked", core.exceptions_checked, faults);
    finish_counters();
  endtask

  // ==========================================================================
  // Commit with the result, and a flush in that cycle
  // ==========================================================================

  // Each pair of loads decodes alone after a pause, so that the older load
  // is at the head when both results leave in one cycle: sp-based pairs on
  // the two early ports, pairs behind a late base on the two back-end pipes.
  // The core commits the older load in its result cycle and flushes from the
  // next uop in that cycle. The committed result must stay on its port and
  // match the trace, and the younger load's result must not be given.
  task test_flush_commit_same_cycle();
    wd_tb_gen gen = new("flush_commit_same_cycle");
    longint   offsets[$] = '{-8, -24, -72, -88, -136, -152};
    int       pairs = 0;
    watchdog = 400000;
    gen.setup();
    void'(gen.load_address(20, wd_tb_gen::HEAP + 64'h400));
    warm(gen, 2, offsets);
    for (int pass = 0; pass < 2; pass++) begin
      pause(gen);
      for (int i = 0; i < 4; i++) begin
        void'(gen.load(14, 20, 64 * i));
        void'(gen.load(15, 20, 64 * i + 16));
      end
    end

    for (int round = 0; round < 40; round++) begin
      pause(gen);
      if (round % 2 == 0) begin
        group_from(gen, gen.trace.insns.size(), 2);
        void'(gen.load(12, 2, offsets[2 * (round / 2 % 3)]));
        void'(gen.load(13, 2, offsets[2 * (round / 2 % 3) + 1]));
      end else begin
        void'(slow_copy(gen, 21, 20, 6));
        group_from(gen, gen.trace.insns.size(), 2);
        void'(gen.load(14, 21, 64 * (round / 2 % 4)));
        void'(gen.load(15, 21, 64 * (round / 2 % 4) + 16));
      end
      void'(gen.addi(16, 16, 1));
      pairs++;
    end

    begin_rules(gen);
    core.issue_delay_pct = 0;
    core.commit_min = core.commit_max;
    core.commit_on_result = 1;
    core.flush_on_result_commit = 1;
    run_program(200000);
    $display("measure: %0d pairs, %0d loads committed in their result cycle, %0d flushes in such a cycle, %0d younger results dropped by them",
             pairs, core.result_commit_loads, core.result_commit_flushes, core.result_flush_dropped);
    expect_at_least("loads committed in their result cycle", core.result_commit_loads, 20);
    expect_at_least("flushes in the cycle of such a commit", core.result_commit_flushes, 20);
    expect_at_least("younger results on a port in such a flush", core.result_flush_dropped, 10);
    finish_counters();
  endtask

  // ==========================================================================
  // Reservation across a full flush or a recovery
  // ==========================================================================

  // The reservation is cleared only by the events of section 6.1 of the
  // Interface Specification. A full flush after the LR, or a recovery whose
  // wrong path holds an SC and a store of the reserved line, leaves it set,
  // so the SC that follows succeeds. No second agent runs.
  task test_squash_reservation();
    wd_tb_gen gen = new("spec_squash_reservation");
    int       flushes = 0;
    int       wrong_paths = 0;
    watchdog = 400000;
    gen.setup();
    data_registers(gen);

    for (int round = 0; round < 16; round++) begin
      logic [63:0] target = wd_tb_gen::HEAP + 64'h3000 + 64'(64 * round) + 64'(8 * (round % 4));
      int          size = round % 4 == 1 ? 2 : 3;
      pause(gen);
      void'(gen.load_address(20, target));
      void'(gen.load(21, 20, 0, size));
      void'(gen.lr(21, 20, size));
      if (round % 2 == 0) begin
        gen.trace.flush_at_commit[gen.addi(16, 16, 1)] = 1;
        flushes++;
      end else begin
        wd_tb_gen wrong = new("wrong");
        int       branch;
        void'(slow_copy(gen, 10, 10, 20));
        branch = gen.branch();
        wrong.regs = gen.regs;
        wrong.pc = gen.pc;
        void'(wrong.store(22, 20, 0, size));
        void'(wrong.sc(24, 20, 23, size));
        gen.trace.wrong_path[branch] = wrong.trace.insns;
        gen.trace.mispredict[branch] = 0;
        wrong_paths++;
      end
      void'(gen.addi(22, 22, 1));
      void'(gen.sc(25, 20, 22, size));
      void'(gen.load(26, 20, 0, size));
    end
    void'(gen.load(12, 2, -8));

    begin_rules(gen);
    run_program(300000);
    $display("measure: spec_squash_reservation: %0d SC after a full flush, %0d after a recovery, %0d flushes, %0d recoveries",
             flushes, wrong_paths, core.flushes, core.recoveries);
    expect_at_least("full flushes", core.flushes, flushes);
    expect_at_least("recoveries", core.recoveries, wrong_paths);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size() - 4);
    finish_counters();
  endtask

  // ==========================================================================
  // Loads in the decode group of an sfence.vma
  // ==========================================================================

  // An sfence.vma of an unrelated page decodes in each slot of a group of
  // four, with loads of known sp in the other slots. The loads are decided
  // at S+4, and a slow older uop keeps the sfence.vma from completing before
  // then, so each of them, older or younger than the sfence.vma, must be
  // held off and counted in DROP_HOLDOFF.
  task test_holdoff_same_group();
    wd_tb_gen gen = new("holdoff_same_group");
    longint   offsets[$] = '{-8, -16, -24, -32};
    int       sfences[$];
    int       held[4];
    int       total = 0;
    watchdog = 400000;
    gen.setup();
    void'(gen.load_address(19, WALK_PAGES));
    warm(gen, 2, offsets);

    for (int round = 0; round < 16; round++) begin
      pause(gen);
      void'(hold_commit(gen, 12));
      group_from(gen, gen.trace.insns.size(), 4);
      for (int slot = 0; slot < 4; slot++) begin
        if (slot == round % 4) sfences.push_back(sfence_vma(gen, 19, 0));
        else void'(gen.load(12 + slot, 2, offsets[slot]));
      end
    end
    pause(gen);
    void'(gen.load(12, 2, -8));

    begin_rules(gen);
    core.tlbsys_in_group = 1;
    run_program(200000);

    foreach (sfences[r]) begin
      wd_tb_uop sfence = first_decode(sfences[r]);
      int       slot = r % 4;
      if (sfence == null) begin
        log.error("stimulus", $sformatf("round %0d: sfence.vma not decoded", r));
        continue;
      end
      foreach (rule_decoded[i]) begin
        wd_tb_uop uop = rule_decoded[i];
        int       place = uop.index - sfences[r] + slot;
        if (uop.wrong_path || !uop.is_load() || place < 0 || place > 3) continue;
        if (uop.d_cycle != sfence.d_cycle || !uop.claim_seen) continue;
        held[place]++;
        total++;
        if (uop.claimed)
          log.error("holdoff", $sformatf("round %0d: load in slot %0d of the group of the sfence.vma in slot %0d claimed: %s",
                                         r, place, slot, uop.describe()));
      end
    end
    $display("measure: loads decided at S+4 in the group of an sfence.vma by slot: %0d %0d %0d %0d",
             held[0], held[1], held[2], held[3]);
    expect_at_least("loads in the decode group of an sfence.vma", total, 40);
    finish_counters();
  endtask

endclass
