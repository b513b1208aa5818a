// ============================================================================
// wd_tb_rules.svh  Meeting rules of the registers, atomics and disambiguator
// ============================================================================

// One burst of a counter-clear test: the clear is written a fixed number of
// cycles after the first burst group is decoded
class wd_tb_clear_segment;

  string       name;
  int          first;
  int          burst;
  int          burst_end;
  int          groups;
  int          offset;
  logic [63:0] ctrl;
  logic [63:0] ctrl_before;
  string       drops[$];
  string       main[$];

endclass

class wd_tb_rules extends wd_tb_killmeet;

  localparam logic [7:0] REG_CTRL          = 8'h00;
  localparam logic [7:0] REG_BUSERR_STATUS = 8'h10;
  localparam logic [7:0] REG_BUSERR_ADDR   = 8'h18;

  // Uops seen at decode, register writes planned for a cycle, recoveries
  wd_tb_uop    rule_decoded[$];
  longint      rule_write_at[$];
  wd_reg_req_t rule_write_req[$];
  longint      rule_recoveries[$];

  // Bus-error monitor: the GetM of the watched line, its error response and
  // the interrupt level of every cycle
  bit          buserr_watch;
  logic [37:0] buserr_line;
  longint      buserr_getm;
  int          buserr_id;
  longint      buserr_error;
  int          buserr_clear_offset;
  bit          buserr_clear_armed;
  bit          buserr_irq[longint];

  // Expected counter range after a clear, and events next to the clear
  longint      clear_low[string];
  longint      clear_high[string];
  int          clear_near[string];

  string counter_names[20] = '{"LD_ALL", "LD_ALL_EARLY", "LD_ALL_UNKNOWN", "LD_ALL_PENDING",
                               "LD_ALL_UNTRACKED", "LD_SP", "LD_SP_EARLY", "LD_SP_UNKNOWN",
                               "LD_SP_PENDING", "CLAIM", "DROP_UTLB_MISS", "DROP_FAULT",
                               "DROP_CROSS", "DROP_NONCACHE", "DROP_UNRESOLVED", "DROP_OVERLAP",
                               "DROP_OVERFLOW", "DROP_EIQ_FULL", "DROP_HOLDOFF", "DROP_DISABLED"};

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "counter_clear_event":      test_counter_clear_event();
      "buserr_clear_drop":        test_buserr_clear_drop();
      "ctrl_enable_timing":       test_ctrl_enable_timing();
      "load_error_before_atomic": test_load_error_before_atomic();
      "fed_overflow_rule":        test_fed_overflow_rule();
      default:                    super.dispatch(name);
    endcase
  endtask

  // ==========================================================================
  // Monitor and stepping helpers
  // ==========================================================================

  virtual function void observe();
    super.observe();
    if (vif.core_lsu_dec_valid_d && vif.lsu_core_dec_ready_d)
      foreach (core.presented[i]) rule_decoded.push_back(core.presented[i]);
    if (vif.core_lsu_recover.valid) rule_recoveries.push_back(cycle);

    // A write planned for the next cycle goes out with the next drive
    for (int i = rule_write_at.size() - 1; i >= 0; i--)
      if (rule_write_at[i] == cycle + 1) begin
        core.reg_request = rule_write_req[i];
        rule_write_at.delete(i);
        rule_write_req.delete(i);
      end

    if (buserr_watch) observe_buserr();
  endfunction

  function void plan_write(longint at, logic [7:0] address, logic [63:0] value);
    wd_reg_req_t request = '{valid: 1, write: 1, addr: address, wdata: value};
    if (at <= cycle) log.error("test", $sformatf("register write planned for cycle %0d in cycle %0d", at, cycle));
    else if (at == cycle + 1) core.reg_request = request;
    else begin
      rule_write_at.push_back(at);
      rule_write_req.push_back(request);
    end
  endfunction

  // First decode of a trace record that is still live
  function longint decode_cycle(int index);
    foreach (rule_decoded[i])
      if (!rule_decoded[i].wrong_path && rule_decoded[i].index == index &&
          rule_decoded[i].d_cycle >= 0 && !rule_decoded[i].squashed)
        return rule_decoded[i].d_cycle;
    return -1;
  endfunction

  task wait_decode(int index, output longint at, input longint limit = 20000);
    longint start = cycle;
    at = decode_cycle(index);
    while (at < 0 && cycle - start < limit) begin
      step();
      at = decode_cycle(index);
    end
    if (at < 0) log.error("test", $sformatf("record %0d not decoded within %0d cycles", index, limit));
  endtask

  task step_to(longint target);
    while (cycle < target) step();
  endtask

  task begin_rules(wd_tb_gen gen);
    rule_decoded.delete();
    rule_write_at.delete();
    rule_write_req.delete();
    rule_recoveries.delete();
    start_block();
    busy_system(0);
    core.bubble_pct = 0;
    load_program(gen.trace);
    core.last_commit_cycle = cycle;
  endtask

  // Decode groups of fixed length from record first on
  function void group_from(wd_tb_gen gen, int first, int length);
    gen.trace.group_length[first] = length;
  endfunction

  // ==========================================================================
  // CNT_CLEAR in the cycle of counter events
  // ==========================================================================

  // Each segment decodes a burst of groups in consecutive cycles while a
  // long uop holds commit, so that loads meet their T2 and D+4 in every cycle
  // around the clear and nothing is decoded between the burst and the read
  // of the counters. A counter event in the cycle of the write may be counted
  // or lost (Interface Specification, section 6.2), events before it are
  // lost and events after it are counted.

  function wd_tb_clear_segment clear_segment(wd_tb_gen gen, string name, int offset,
                                             logic [63:0] ctrl = 64'h7);
    wd_tb_clear_segment segment = new();
    segment.name = name;
    segment.offset = offset;
    segment.ctrl = ctrl;
    segment.ctrl_before = 64'h7;
    pause(gen);
    segment.first = gen.trace.insns.size();
    void'(hold_commit(gen, 300));
    group_from(gen, segment.first, 1);
    return segment;
  endfunction

  function void start_burst(wd_tb_gen gen, wd_tb_clear_segment segment, int groups);
    segment.burst = gen.trace.insns.size();
    segment.groups = groups;
  endfunction

  // Two passes, so that the micro-TLB has been refilled from the DTLB
  function void warm(wd_tb_gen gen, int base, longint offsets[$]);
    for (int pass = 0; pass < 2; pass++) begin
      pause(gen);
      foreach (offsets[i]) void'(gen.load(12 + i % 4, base, offsets[i]));
    end
  endfunction

  function void count_event(string name, longint at, longint clear_at);
    if (at > clear_at) clear_low[name]++;
    if (at >= clear_at) clear_high[name]++;
    if (at >= clear_at - 1 && at <= clear_at + 1) clear_near[$sformatf("%s%0d", name, at - clear_at + 1)]++;
  endfunction

  function int near_count(string name, int place);
    string key = $sformatf("%s%0d", name, place);
    return clear_near.exists(key) ? clear_near[key] : 0;
  endfunction

  function void check_clear_segment(wd_tb_clear_segment segment, longint clear_at, longint read_at);
    longint joint_value = 0;
    string  joint_name = "joint";
    string  line;

    clear_low.delete();
    clear_high.delete();
    clear_near.delete();
    foreach (counter_names[c]) begin
      clear_low[counter_names[c]] = 0;
      clear_high[counter_names[c]] = 0;
    end
    clear_low[joint_name] = 0;
    clear_high[joint_name] = 0;

    foreach (rule_decoded[i]) begin
      wd_tb_uop uop = rule_decoded[i];
      longint   t2 = uop.d_cycle + 2;
      longint   d4 = uop.d_cycle + 4;
      if (!uop.wrong_path && uop.index >= segment.burst && uop.index < segment.burst_end &&
          uop.d_cycle > clear_at - segment.offset + segment.groups - 1)
        log.error("stimulus", $sformatf("%s: burst not decoded in consecutive cycles: %s", segment.name,
                                        uop.describe()));
      if (!uop.is_load() || uop.d_cycle < clear_at - 6 || uop.d_cycle > read_at) continue;
      if (uop.squashed && uop.squash_cycle <= d4) begin
        log.error("stimulus", $sformatf("%s: load squashed before D+4: %s", segment.name, uop.describe()));
        continue;
      end
      if (!uop.pred_valid) begin
        log.error("stimulus", $sformatf("%s: no model outcome for %s", segment.name, uop.describe()));
        continue;
      end

      // T2: cause of resolution
      count_event("LD_ALL", t2, clear_at);
      if (uop.pred.res_certain) count_event("LD_ALL_EARLY", t2, clear_at);
      else if (uop.pred.res_possible)
        log.error("stimulus", $sformatf("%s: model leaves the resolution open: %s", segment.name,
                                        uop.describe()));
      else if (uop.pred.cause == RES_UNKNOWN) count_event("LD_ALL_UNKNOWN", t2, clear_at);
      else if (uop.pred.cause == RES_PENDING) count_event("LD_ALL_PENDING", t2, clear_at);
      else count_event("LD_ALL_UNTRACKED", t2, clear_at);
      if (uop.dec.rs1 == 2) begin
        count_event("LD_SP", t2, clear_at);
        if (uop.pred.res_certain) count_event("LD_SP_EARLY", t2, clear_at);
        else if (uop.pred.cause == RES_UNKNOWN) count_event("LD_SP_UNKNOWN", t2, clear_at);
        else count_event("LD_SP_PENDING", t2, clear_at);
      end

      // D+4: claim, or the drop cause the segment sets up
      if (!uop.pred.res_certain) continue;
      if (!uop.claim_seen) begin
        log.error("stimulus", $sformatf("%s: no claim decision for %s", segment.name, uop.describe()));
        continue;
      end
      if (uop.claimed) count_event("CLAIM", d4, clear_at);
      else if (segment.drops.size() == 1) count_event(segment.drops[0], d4, clear_at);
      else if (segment.drops.size() == 0)
        log.error("claim", $sformatf("%s: resolved load not claimed: %s", segment.name, uop.describe()));
      else begin
        count_event(joint_name, d4, clear_at);
        foreach (segment.drops[k]) clear_high[segment.drops[k]]++;
      end
    end

    // Every counter after the clear
    line = "";
    foreach (counter_names[c]) begin
      string  name = counter_names[c];
      longint value = longint'(counters[name]);
      bit     joint = 0;
      foreach (segment.drops[k]) if (segment.drops.size() > 1 && segment.drops[k] == name) joint = 1;
      if (joint) joint_value += value;
      else if (value < clear_low[name] || value > clear_high[name])
        log.error("counters", $sformatf("%s: %s reads %0d after CNT_CLEAR in cycle %0d, expected %0d to %0d (events at W-1, W, W+1: %0d %0d %0d)",
                                        segment.name, name, value, clear_at, clear_low[name],
                                        clear_high[name], near_count(name, 0), near_count(name, 1),
                                        near_count(name, 2)));
      if (value != 0 || clear_high[name] != 0)
        line = {line, $sformatf(" %s %0d [%0d..%0d]", name, value, clear_low[name], clear_high[name])};
    end
    if (segment.drops.size() > 1) begin
      string names = "";
      foreach (segment.drops[k]) names = {names, k == 0 ? "" : "+", segment.drops[k]};
      if (joint_value < clear_low[joint_name] || joint_value > clear_high[joint_name])
        log.error("counters", $sformatf("%s: %s reads %0d after CNT_CLEAR in cycle %0d, expected %0d to %0d",
                                        segment.name, names, joint_value, clear_at,
                                        clear_low[joint_name], clear_high[joint_name]));
      line = {line, $sformatf(" %s %0d [%0d..%0d]", names, joint_value, clear_low[joint_name],
                              clear_high[joint_name])};
    end
    $display("measure: %s: clear in cycle %0d, D0+%0d:%s", segment.name, clear_at, segment.offset, line);

    // The burst must put events of its own counters in W-1, W and W+1
    foreach (segment.main[k]) begin
      string name = segment.main[k];
      if (near_count(name, 0) == 0 || near_count(name, 1) == 0 || near_count(name, 2) == 0)
        log.error("stimulus", $sformatf("%s: %s has events %0d %0d %0d at W-1, W, W+1", segment.name,
                                        name, near_count(name, 0), near_count(name, 1),
                                        near_count(name, 2)));
    end
  endfunction

  task test_counter_clear_event();
    wd_tb_gen           gen = new("counter_clear_event");
    wd_tb_clear_segment segments[$];
    wd_tb_clear_segment segment;
    logic [63:0]        fresh = wd_tb_ptw::RAM_VA + 64'h0003_0000;
    logic [63:0]        user_page = wd_tb_ptw::FAULT_VA + 64'(5 * 4096) + 64'h100;
    logic [63:0]        io = wd_tb_ptw::IO_VA + 64'h200;
    longint             stack_offsets[$] = '{-8, -520, -1032};
    longint             global_offsets[$] = '{16, 80};
    longint             io_offsets[$] = '{0, 64};
    string              store_drop = fed ? "DROP_OVERLAP" : "DROP_UNRESOLVED";
    int                 cleared = 0;
    watchdog = 600000;

    // sp UNKNOWN from reset: sp loads before any flush, each faulting at VA 0
    gen.seed_memory();
    segment = clear_segment(gen, "sp_unknown", 5);
    start_burst(gen, segment, 8);
    for (int g = 0; g < 8; g++) begin
      group_from(gen, gen.trace.insns.size(), 2);
      void'(gen.load_fault(10 + g % 4, 2, 64 + 8 * g, 13));
      void'(gen.addi(16, 16, 1));
    end
    segment.main = '{"LD_ALL", "LD_ALL_UNKNOWN", "LD_SP", "LD_SP_UNKNOWN"};
    segment.burst_end = gen.trace.insns.size();
    segments.push_back(segment);

    // Bases, and the pages and lines the bursts use
    pause(gen);
    void'(gen.load_address(2, wd_tb_gen::STACK_TOP));
    void'(gen.load_address(3, wd_tb_gen::GLOBALS));
    void'(gen.load_address(4, wd_tb_gen::THREAD));
    void'(gen.addi(8, 2, 0));
    void'(gen.load_address(10, wd_tb_gen::HEAP));
    for (int r = 11; r < 16; r++) void'(gen.addi(r, 10, 8 * r));
    void'(gen.addi(5, 0, 1));
    warm(gen, 2, stack_offsets);
    warm(gen, 3, global_offsets);
    for (int k = 0; k < 8; k++) seed_page(gen, fresh + 64'(4096 * k));
    for (logic [63:0] a = wd_tb_ptw::IO_VA; a < wd_tb_ptw::IO_VA + 64'h800; a += 8)
      seed_word(gen, a, {32'($urandom()), 32'($urandom())});

    // Four early loads a group, twice the claim rate, so the EIQ fills up
    // and the clear meets both claims and drops with the EIQ full
    segment = clear_segment(gen, "claim_eiq", 13);
    start_burst(gen, segment, 14);
    for (int g = 0; g < 14; g++) begin
      group_from(gen, gen.trace.insns.size(), 4);
      void'(gen.load(12, 2, -8 - 8 * (g % 8)));
      void'(gen.load(13, 8, -520 - 8 * (g % 8)));
      void'(gen.load(14, 2, -1032 - 8 * (g % 8)));
      void'(gen.load(15, 8, -72 - 8 * (g % 8)));
    end
    segment.drops = '{"DROP_EIQ_FULL"};
    segment.main = '{"LD_ALL", "LD_ALL_EARLY", "LD_SP", "LD_SP_EARLY", "DROP_EIQ_FULL"};
    // Without the stack cache the EIQ is full before the clear, so claims
    // around it are left to the sp_pending burst
    if (stack_cache) segment.main.push_back("CLAIM");
    segment.burst_end = gen.trace.insns.size();
    segments.push_back(segment);

    // UNKNOWN after a full flush, PENDING on a slow producer, untracked bases
    pause(gen);
    gen.trace.flush_at_commit[gen.addi(16, 16, 1)] = 1;
    warm(gen, 2, stack_offsets);
    segment = clear_segment(gen, "unknown_pending", 7);
    void'(slow_copy(gen, 20, 2, 300));
    start_burst(gen, segment, 8);
    for (int g = 0; g < 8; g++) begin
      group_from(gen, gen.trace.insns.size(), 4);
      void'(gen.load(12, 10, 8 * g));
      void'(gen.load(13, 20, -8 - 8 * g));
      void'(gen.load(14, 2, -8 - 8 * g));
      void'(gen.load(15, 8, -520 - 8 * g));
    end
    segment.drops = '{"DROP_EIQ_FULL"};
    if (track_all) segment.main = '{"LD_ALL_UNKNOWN", "LD_ALL_PENDING", "LD_ALL_EARLY"};
    else segment.main = '{"LD_ALL_UNTRACKED", "LD_ALL_EARLY"};
    segment.burst_end = gen.trace.insns.size();
    segments.push_back(segment);
    // The flush left the other registers UNKNOWN, so they are set again
    pause(gen);
    void'(gen.load_address(10, wd_tb_gen::HEAP));
    for (int r = 11; r < 16; r++) void'(gen.addi(r, 10, 8 * r));
    void'(gen.addi(5, 0, 1));

    // sp PENDING on a slow copy of itself
    warm(gen, 2, stack_offsets);
    segment = clear_segment(gen, "sp_pending", 5);
    void'(slow_copy(gen, 2, 2, 300));
    start_burst(gen, segment, 8);
    for (int g = 0; g < 8; g++) begin
      group_from(gen, gen.trace.insns.size(), 3);
      void'(gen.load(12, 2, -8 - 8 * g));
      void'(gen.load(13, 8, -520 - 8 * g));
      void'(gen.addi(16, 16, 1));
    end
    segment.drops = '{"DROP_EIQ_FULL"};
    segment.main = '{"LD_SP_PENDING", "LD_ALL_PENDING", "CLAIM"};
    segment.burst_end = gen.trace.insns.size();
    segments.push_back(segment);

    // Resolved loads dropped with EARLY_EN clear
    warm(gen, 2, stack_offsets);
    segment = clear_segment(gen, "disabled", 6, 64'h6);
    start_burst(gen, segment, 8);
    for (int g = 0; g < 8; g++) begin
      group_from(gen, gen.trace.insns.size(), 2);
      void'(gen.load(12, 2, -8 - 8 * g));
      void'(gen.load(13, 8, -520 - 8 * g));
    end
    segment.drops = '{"DROP_DISABLED"};
    segment.main = '{"DROP_DISABLED"};
    segment.burst_end = gen.trace.insns.size();
    segments.push_back(segment);

    // Resolved loads dropped during the hold-off of an sfence.vma
    warm(gen, 2, stack_offsets);
    segment = clear_segment(gen, "holdoff", 7);
    void'(gen.sfence());
    start_burst(gen, segment, 8);
    for (int g = 0; g < 8; g++) begin
      group_from(gen, gen.trace.insns.size(), 2);
      void'(gen.load(12, 2, -8 - 8 * g));
      void'(gen.load(13, 8, -520 - 8 * g));
    end
    segment.drops = '{"DROP_HOLDOFF"};
    segment.main = '{"DROP_HOLDOFF"};
    segment.burst_end = gen.trace.insns.size();
    segments.push_back(segment);

    // Line-crossing loads
    warm(gen, 2, stack_offsets);
    segment = clear_segment(gen, "cross", 5);
    start_burst(gen, segment, 8);
    for (int g = 0; g < 8; g++) begin
      group_from(gen, gen.trace.insns.size(), 2);
      void'(gen.load(12, 2, -4 - 64 * (g + 1)));
      void'(gen.load(13, 8, -516 - 64 * g));
    end
    segment.drops = '{"DROP_CROSS"};
    segment.main = '{"DROP_CROSS"};
    segment.burst_end = gen.trace.insns.size();
    segments.push_back(segment);

    // Pages never translated before, one a group through s0
    segment = clear_segment(gen, "utlb_miss", 6);
    void'(gen.load_address(8, fresh + 64'h40));
    start_burst(gen, segment, 8);
    for (int g = 0; g < 8; g++) begin
      group_from(gen, gen.trace.insns.size(), 4);
      void'(gen.load(12, 8, 8 * g));
      void'(gen.addi(8, 8, 2000));
      void'(gen.addi(8, 8, 2000));
      void'(gen.addi(8, 8, 96));
    end
    segment.drops = '{"DROP_UTLB_MISS"};
    segment.main = '{"DROP_UTLB_MISS"};
    segment.burst_end = gen.trace.insns.size();
    segments.push_back(segment);
    pause(gen);
    void'(gen.addi(8, 2, 0));

    // A user page read in S mode. The micro-TLB keeps a translation that
    // faults, so after two passes the loads count as fault drops.
    pause(gen);
    void'(gen.load_address(8, user_page));
    for (int pass = 0; pass < 2; pass++) begin
      pause(gen);
      void'(gen.load_fault(12, 8, 0, 13));
    end
    segment = clear_segment(gen, "fault", 7);
    start_burst(gen, segment, 8);
    for (int g = 0; g < 8; g++) begin
      group_from(gen, gen.trace.insns.size(), 2);
      void'(gen.load_fault(12, 8, 8 * g, 13));
      void'(gen.load_fault(13, 8, 512 + 8 * g, 13));
    end
    segment.drops = '{"DROP_FAULT"};
    segment.main = '{"DROP_FAULT"};
    segment.burst_end = gen.trace.insns.size();
    segments.push_back(segment);

    // Device memory, kept in the micro-TLB as well
    pause(gen);
    void'(gen.load_address(8, io));
    warm(gen, 8, io_offsets);
    segment = clear_segment(gen, "noncache", 5);
    start_burst(gen, segment, 8);
    for (int g = 0; g < 8; g++) begin
      group_from(gen, gen.trace.insns.size(), 2);
      void'(gen.load(12, 8, 8 * g));
      void'(gen.load(13, 8, 128 + 8 * g));
    end
    segment.drops = '{"DROP_NONCACHE"};
    segment.main = '{"DROP_NONCACHE"};
    segment.burst_end = gen.trace.insns.size();
    segments.push_back(segment);
    pause(gen);
    void'(gen.addi(8, 2, 0));

    // An older store whose base is PENDING
    warm(gen, 2, stack_offsets);
    segment = clear_segment(gen, "unresolved", 6);
    void'(slow_copy(gen, 21, 2, 300));
    void'(gen.store(12, 21, -1024));
    start_burst(gen, segment, 8);
    for (int g = 0; g < 8; g++) begin
      group_from(gen, gen.trace.insns.size(), 2);
      void'(gen.load(12, 2, -8 - 8 * g));
      void'(gen.load(13, 8, -520 - 8 * g));
    end
    segment.drops = '{"DROP_UNRESOLVED"};
    segment.main = '{"DROP_UNRESOLVED"};
    segment.burst_end = gen.trace.insns.size();
    segments.push_back(segment);

    // Older resolved stores that overlap every load
    warm(gen, 2, stack_offsets);
    segment = clear_segment(gen, "overlap", 7);
    for (int g = 0; g < 8; g++) begin
      void'(gen.store(14, 2, -8 - 8 * g));
      void'(gen.store(15, 8, -520 - 8 * g));
    end
    start_burst(gen, segment, 8);
    for (int g = 0; g < 8; g++) begin
      group_from(gen, gen.trace.insns.size(), 2);
      void'(gen.load(12, 2, -8 - 8 * g));
      void'(gen.load(13, 8, -520 - 8 * g));
    end
    segment.drops.push_back(store_drop);
    segment.main.push_back(store_drop);
    segment.burst_end = gen.trace.insns.size();
    segments.push_back(segment);

    // 40 stores in flight overflow the 32-entry disambiguator
    warm(gen, 2, stack_offsets);
    segment = clear_segment(gen, "overflow", 5);
    for (int i = 0; i < 40; i++) void'(gen.store(10 + i % 6, 2, -1536 - 8 * i));
    start_burst(gen, segment, 8);
    for (int g = 0; g < 8; g++) begin
      group_from(gen, gen.trace.insns.size(), 2);
      void'(gen.load(12, 2, -8 - 8 * g));
      void'(gen.load(13, 8, -520 - 8 * g));
    end
    segment.drops.push_back(fed ? "DROP_OVERFLOW" : "DROP_UNRESOLVED");
    segment.main = segment.drops;
    segment.burst_end = gen.trace.insns.size();
    segments.push_back(segment);
    pause(gen);
    void'(gen.load(12, 2, -8));

    // Each clear is written a fixed number of cycles into its burst, and the
    // counters are read while the held uop keeps the next segment back
    begin_rules(gen);
    foreach (segments[s]) begin
      longint first_at;
      longint burst_at;
      longint clear_at;
      segment = segments[s];
      wait_decode(segment.first, first_at);
      if (segment.ctrl != segment.ctrl_before) write_register(REG_CTRL, segment.ctrl);
      wait_decode(segment.burst, burst_at);
      if (first_at < 0 || burst_at < 0) break;
      clear_at = burst_at + segment.offset;
      plan_write(clear_at, REG_CTRL, segment.ctrl | 64'h8);
      step_to(burst_at + segment.groups + 8);
      read_counters();
      check_clear_segment(segment, clear_at, cycle);
      cleared++;
      if (segment.ctrl != segment.ctrl_before) write_register(REG_CTRL, segment.ctrl_before);
    end
    run_program(400000);
    expect_at_least("segments checked", cleared, segments.size());
    expect_at_least("uops committed", core.committed, gen.trace.insns.size() - 40);
  endtask

  // ==========================================================================
  // BUSERR_STATUS clear in the cycle of a dropped commit-buffer entry
  // ==========================================================================

  function void observe_buserr();
    buserr_irq[cycle] = vif.lsu_core_buserr_irq;
    if (vif.lsu_l2_req.valid && vif.l2_lsu_req_ready && vif.lsu_l2_req.op == L2_GETM &&
        vif.lsu_l2_req.addr[43:6] == buserr_line && buserr_getm < 0) begin
      buserr_getm = cycle;
      buserr_id = int'(vif.lsu_l2_req.id);
      // With a fixed L2 latency the drop follows the GetM by a fixed delay,
      // taken from the rounds without an earlier drop
      if (buserr_clear_armed) plan_write(cycle + longint'(buserr_clear_offset), REG_BUSERR_STATUS, 64'h1);
    end
    if (vif.l2_lsu_rsp.valid && vif.lsu_l2_rsp_ready && vif.l2_lsu_rsp.last &&
        vif.l2_lsu_rsp.error && buserr_getm >= 0 && int'(vif.l2_lsu_rsp.id) == buserr_id &&
        buserr_error < 0)
      buserr_error = cycle;
  endfunction

  // First cycle at or after from with the interrupt at level, or -1
  function longint irq_edge(longint from, longint to, bit level);
    for (longint c = from; c <= to; c++)
      if (buserr_irq.exists(c) && buserr_irq[c] == level) return c;
    return -1;
  endfunction

  // Stores to lines A and B are dropped after L2 errors on their GetM, B
  // more than 100 cycles after A. A round without A gives the drop cycle of
  // B from the interrupt edge: PENDING is set from the cycle after the drop,
  // and the interrupt follows PENDING. Later rounds clear PENDING at the
  // drop cycle plus k. Before the drop B is logged and PENDING ends set;
  // in the drop cycle PENDING stays set and the address is either; after
  // it, B finds PENDING set, A stays logged and the clear ends PENDING.
  task test_buserr_clear_drop();
    int          offsets[$] = '{-100, -100, -3, -2, -1, 0, 1, 2, 3, -100};
    int          delay = -1;
    int          rounds = 0;
    int          either = 0;
    watchdog = 400000;
    foreach (offsets[round]) begin
      wd_tb_gen    gen = new("buserr_clear_drop");
      int          k = offsets[round];
      bit          calibrate = k == -100;
      logic [63:0] va_a = wd_tb_gen::HEAP + 64'h2000 + 64'(256 * round) + 64'h18;
      logic [63:0] va_b = va_a + 64'h80;
      logic [63:0] pa_a = va_a + RAM_OFFSET;
      logic [63:0] pa_b = va_b + RAM_OFFSET;
      logic [63:0] status;
      logic [63:0] address;
      longint      drop;
      longint      end_cycle;

      gen.setup();
      void'(gen.load_address(22, va_a));
      void'(gen.load_address(23, va_b));
      void'(gen.load(14, 10, 0));
      pause(gen);
      if (!calibrate) void'(gen.store_lost(11, 22, 0));
      pause(gen);
      void'(gen.store_lost(12, 23, 0));
      pause(gen);
      void'(gen.load(14, 23, 0));
      void'(gen.load(15, 22, 0));

      if (round == 0) start_block();
      else begin
        reset_block(3);
        core = new(vif, log, track_all, fed);
      end
      busy_system(0);
      l2.min_latency = 16;
      l2.max_latency = 16;
      if (!calibrate) l2.error_count[line_of(va_a)] = 1;
      l2.error_count[line_of(va_b)] = 1;
      buserr_line = line_of(va_b);
      buserr_getm = -1;
      buserr_error = -1;
      buserr_irq.delete();
      buserr_clear_armed = !calibrate && delay >= 0;
      buserr_clear_offset = delay + k;
      buserr_watch = 1;
      load_program(gen.trace);
      run_program(100000);
      end_cycle = cycle;
      buserr_watch = 0;
      read_register(REG_BUSERR_STATUS, status);
      read_register(REG_BUSERR_ADDR, address);

      if (buserr_getm < 0 || buserr_error < 0) begin
        log.error("buserr", $sformatf("round %0d: no failed GetM seen for line B", round));
        continue;
      end
      if (!calibrate && !buserr_irq[buserr_getm])
        log.error("buserr", $sformatf("round %0d: interrupt low after the drop of A", round));
      if (vif.lsu_core_buserr_irq !== status[0])
        log.error("buserr", $sformatf("round %0d: interrupt %0d with PENDING %0d", round,
                                      vif.lsu_core_buserr_irq, status[0]));

      if (calibrate) begin
        longint rise = irq_edge(buserr_error - 4, end_cycle, 1);
        if (rise < 0) begin
          log.error("buserr", $sformatf("round %0d: interrupt never rose after the drop of B", round));
          continue;
        end
        drop = rise - 1;
        if (irq_edge(buserr_getm - 20, rise - 1, 1) >= 0)
          log.error("buserr", $sformatf("round %0d: interrupt high before the drop", round));
        if (delay >= 0 && drop - buserr_getm != delay)
          log.error("buserr", $sformatf("round %0d: drop %0d cycles after the GetM, %0d before",
                                        round, drop - buserr_getm, delay));
        if (delay < 0) delay = int'(drop - buserr_getm);
        if (status[0] !== 1'b1 || address[43:0] !== pa_b[43:0])
          log.error("buserr", $sformatf("round %0d: PENDING %0d, BUSERR_ADDR %h after the drop of B at %h",
                                        round, status[0], address[43:0], pa_b[43:0]));
        $display("measure: round %0d: GetM in %0d, error response in %0d, drop in %0d, interrupt from %0d",
                 round, buserr_getm, buserr_error, drop, rise);
        rounds++;
        continue;
      end

      // Interrupt cycle by cycle around the drop and the clear
      drop = buserr_getm + longint'(delay);
      for (longint c = buserr_getm; c <= drop + 8; c++) begin
        bit expected;
        if (k < 0) expected = !(c >= drop + k + 1 && c <= drop);
        else if (k == 0) expected = 1;
        else expected = c <= drop + k;
        if (!buserr_irq.exists(c) || buserr_irq[c] !== expected)
          log.error("buserr", $sformatf("round %0d, clear at drop %0d: interrupt %0d in cycle drop %0d, expected %0d",
                                        round, k, buserr_irq.exists(c) ? int'(buserr_irq[c]) : -1,
                                        c - drop, expected));
      end
      if (k < 0 && (status[0] !== 1'b1 || address[43:0] !== pa_b[43:0]))
        log.error("buserr", $sformatf("round %0d, clear at drop %0d: PENDING %0d, BUSERR_ADDR %h, expected 1 and B %h",
                                      round, k, status[0], address[43:0], pa_b[43:0]));
      if (k == 0 && (status[0] !== 1'b1 || address[43:0] !== pa_a[43:0] && address[43:0] !== pa_b[43:0]))
        log.error("buserr", $sformatf("round %0d, clear in the drop cycle: PENDING %0d, BUSERR_ADDR %h, expected 1 and A %h or B %h",
                                      round, status[0], address[43:0], pa_a[43:0], pa_b[43:0]));
      if (k > 0 && (status[0] !== 1'b0 || address[43:0] !== pa_a[43:0]))
        log.error("buserr", $sformatf("round %0d, clear at drop %0d: PENDING %0d, BUSERR_ADDR %h, expected 0 and A %h",
                                      round, k, status[0], address[43:0], pa_a[43:0]));
      if (k == 0) either = address[43:0] === pa_b[43:0] ? 2 : 1;
      $display("measure: round %0d: clear at drop %0d, PENDING %0d, BUSERR_ADDR %h (A %h, B %h)", round, k,
               status[0], address[43:0], pa_a[43:0], pa_b[43:0]);
      rounds++;
    end
    expect_at_least("rounds checked", rounds, offsets.size());
    if (either != 0)
      $display("measure: a clear in the drop cycle keeps PENDING and logs %s", either == 2 ? "B" : "A");
  endtask

  // ==========================================================================
  // The cycle at which EARLY_EN and ELIM_EN take effect
  // ==========================================================================

  // Every segment decodes a group a cycle, each with an sp and an s0 load
  // that meet the claim conditions and two addi of s0 that are eliminated
  // when ELIM_EN allows. CTRL is written W cycles after the first group: a
  // claim decided in W+1 or later and a group with its T2 in W+1 or later
  // follow the new value (Interface Specification, section 9).
  task test_ctrl_enable_timing();
    wd_tb_gen    gen = new("ctrl_enable_timing");
    logic [63:0] values[7] = '{64'h7, 64'h6, 64'h7, 64'h5, 64'h7, 64'h4, 64'h7};
    int          offsets[6] = '{6, 7, 5, 6, 7, 5};
    int          bursts[6];
    int          sides[2][2] = '{'{0, 0}, '{0, 0}};
    int          disabled = 0;
    int          eiq_drops = 0;
    longint      offsets_warm[$] = '{-8, -520};
    logic [63:0] value;
    watchdog = 300000;
    gen.setup();
    warm(gen, 2, offsets_warm);
    foreach (bursts[s]) begin
      pause(gen);
      bursts[s] = gen.trace.insns.size();
      for (int g = 0; g < 10; g++) begin
        group_from(gen, gen.trace.insns.size(), 4);
        void'(gen.load(12, 2, -8 - 8 * ((g + s) % 8)));
        void'(gen.addi(8, 8, 8));
        void'(gen.load(13, 8, -528 - 8 * ((g + 2 * s) % 8)));
        void'(gen.addi(8, 8, -8));
      end
    end
    pause(gen);
    void'(gen.load(12, 2, -8));

    begin_rules(gen);
    foreach (bursts[s]) begin
      longint burst_at;
      longint write_at;
      wait_decode(bursts[s], burst_at);
      if (burst_at < 0) break;
      write_at = burst_at + offsets[s];
      plan_write(write_at, REG_CTRL, values[s+1]);
      step_to(burst_at + 18);

      foreach (rule_decoded[i]) begin
        wd_tb_uop uop = rule_decoded[i];
        bit       early_new;
        bit       elim_new;
        if (uop.wrong_path || uop.index < bursts[s] || uop.index >= bursts[s] + 40 || uop.squashed) continue;
        early_new = uop.d_cycle + 4 >= write_at + 1;
        elim_new  = uop.d_cycle + 2 >= write_at + 1;
        if (uop.is_load()) begin
          bit enabled = early_new ? values[s+1][0] : values[s][0];
          if (!uop.claim_seen || !uop.pred_valid || !uop.pred.res_certain) begin
            log.error("stimulus", $sformatf("load not resolved or no claim decision: %s", uop.describe()));
            continue;
          end
          // The claim rate is given for the full build only, so elsewhere a
          // load may be dropped with the EIQ full
          if (enabled && !uop.claimed && !(track_all && stack_cache && fed)) eiq_drops++;
          else if (uop.claimed != enabled)
            log.error("ctrl", $sformatf("EARLY_EN written in %0d (%h to %h): load claimed %0d at D+4 %0d, expected %0d: %s",
                                        write_at, values[s], values[s+1], uop.claimed,
                                        uop.d_cycle + 4, enabled, uop.describe()));
          if (!enabled) disabled++;
          if (values[s][0] != values[s+1][0]) sides[0][early_new]++;
        end else if (uop.dec.op == OP_ADDI) begin
          bit enabled = elim_new ? values[s+1][1] : values[s][1];
          if (!uop.pred_valid || !uop.pred.elim_certain) begin
            log.error("stimulus", $sformatf("addi not certain to be eliminated: %s", uop.describe()));
            continue;
          end
          if (uop.eliminated != enabled)
            log.error("ctrl", $sformatf("ELIM_EN written in %0d (%h to %h): addi eliminated %0d with T2 %0d, expected %0d: %s",
                                        write_at, values[s], values[s+1], uop.eliminated,
                                        uop.d_cycle + 2, enabled, uop.describe()));
          if (values[s][1] != values[s+1][1]) sides[1][elim_new]++;
        end
      end
    end
    run_program(200000);
    $display("measure: EARLY_EN changes: %0d loads before and %0d after; ELIM_EN changes: %0d addi before and %0d after",
             sides[0][0], sides[0][1], sides[1][0], sides[1][1]);
    foreach (sides[b]) begin
      expect_at_least("uops decided on the old value", sides[b][0], 8);
      expect_at_least("uops decided on the new value", sides[b][1], 8);
    end
    read_register(REG_CTRL, value);
    if (value !== 64'h7) log.error("ctrl", $sformatf("CTRL reads %h at the end", value));
    read_counters();
    if (longint'(counters["DROP_DISABLED"]) != disabled)
      log.error("counters", $sformatf("DROP_DISABLED %0d, %0d resolved loads decided with EARLY_EN clear",
                                      counters["DROP_DISABLED"], disabled));
    if (longint'(counters["CLAIM"]) != core.claims)
      log.error("counters", $sformatf("CLAIM %0d, %0d claims on the port", counters["CLAIM"], core.claims));
    if (longint'(counters["DROP_EIQ_FULL"]) != eiq_drops)
      log.error("counters", $sformatf("DROP_EIQ_FULL %0d, %0d enabled loads not claimed",
                                      counters["DROP_EIQ_FULL"], eiq_drops));
  endtask

  // ==========================================================================
  // A younger load takes the L2 error ahead of an older atomic
  // ==========================================================================

  // The L2 answers after a fixed 60 cycles and fails the first request of
  // the armed line. In a held round a long uop keeps the atomic from its
  // start until the load's error has come back: the load takes the access
  // fault and the atomic then fetches the line again and performs. In a
  // merged round the atomic is the oldest uop, so it misses while the
  // load's request is open and merges into it (Interface Specification,
  // section 6.2), and both fail: the atomic with its access fault, and the
  // load, squashed by the atomic's trap, runs again and reads the line.
  task test_load_error_before_atomic();
    wd_tb_gen    gen = new("load_error_before_atomic");
    logic [63:0] region = wd_tb_ptw::RAM_VA + 64'h000c_0000;
    string       ops[4] = '{"amoadd", "amoswap", "amoor", "amomaxu"};
    logic [37:0] armed[$];
    int          faults = 0;
    watchdog = 800000;
    gen.setup();
    seed_page(gen, region);
    void'(gen.load_address(20, region + 64'h40));
    void'(gen.load(14, 20, 0));

    for (int round = 0; round < 16; round++) begin
      logic [63:0] line_x = region + 64'(256 * round);
      logic [63:0] line_y = line_x + 64'h80;
      int          kind = round % 8;
      int          size = round < 8 ? 3 : 2;
      string       op = ops[round % 4];
      bit          same = kind inside {0, 2, 4, 6, 7};
      logic [63:0] target = same ? line_x + 64'h20 : line_y + 64'h20;
      int          base = same ? 20 : 21;

      // Fresh lines of a page in the DTLB
      void'(gen.load_address(20, line_x));
      void'(gen.load_address(21, line_y));
      if (kind == 5) void'(gen.lr(24, 20, size));
      pause(gen);
      armed.push_back(line_of(target));
      l2.error_count[line_of(target)] = 1;

      case (kind)
        // AMO held, load of its line or of another line
        0, 1: begin
          void'(hold_commit(gen, 300));
          void'(gen.amo(op, 22, 20, 11, size));
          void'(gen.load_fault(23, base, 64'h20, 5));
          faults++;
        end
        // LR held, then SC after the load's trap: the trap clears nothing
        2, 3: begin
          void'(hold_commit(gen, 300));
          void'(gen.lr(22, 20, size));
          void'(gen.load_fault(23, base, 64'h20, 5));
          void'(gen.sc(25, 20, 11, size));
          faults++;
        end
        // SC without a reservation fails without a request
        4: begin
          void'(hold_commit(gen, 300));
          void'(gen.sc(22, 20, 11, size));
          void'(gen.load_fault(23, base, 64'h20, 5));
          faults++;
        end
        // SC of a line reserved before, load of another line
        5: begin
          void'(hold_commit(gen, 300));
          void'(gen.sc(22, 20, 11, size));
          void'(gen.load_fault(23, base, 64'h20, 5));
          faults++;
        end
        // AMO merged into the load's failing miss
        6: begin
          group_from(gen, gen.trace.insns.size(), 2);
          void'(gen.atomic_l2_error("amo", op, 22, 20, 11, size));
          void'(gen.load(23, base, 64'h20));
          faults++;
        end
        // LR merged into the load's failing miss, so the SC fails
        default: begin
          group_from(gen, gen.trace.insns.size(), 2);
          void'(gen.atomic_l2_error("lr", "lr", 22, 20, 0, size));
          void'(gen.load(23, base, 64'h20));
          void'(gen.sc(25, 20, 11, size));
          faults++;
        end
      endcase

      // The line after the error: memory holds what the atomic left
      void'(gen.load(26, base, 64'h20));
      void'(gen.load(27, 20, 0, size));
    end

    start_block();
    busy_system(0);
    l2.min_latency = 60;
    l2.max_latency = 60;
    load_program(gen.trace);
    run_program(800000);
    $display("measure: %0d rounds with an L2 error, %0d error responses, %0d exceptions checked",
             armed.size(), l2.errors_sent, core.exceptions_checked);
    expect_at_least("exceptions checked", core.exceptions_checked, faults);
    if (l2.errors_sent != armed.size())
      log.error("test", $sformatf("%0d error responses for %0d armed lines", l2.errors_sent, armed.size()));
    foreach (armed[i])
      if (l2.error_count.exists(armed[i]) && l2.error_count[armed[i]] != 0)
        log.error("test", $sformatf("line %h: its error response was never taken", armed[i]));
    expect_at_least("uops committed", core.committed, gen.trace.insns.size() - faults);
    finish_counters();
  endtask

  // ==========================================================================
  // Disambiguator overflow (Interface Specification, section 5.2)
  // ==========================================================================

  // 32 stores behind a long uop take every disambiguator entry, and a
  // mispredicted branch follows with 8 more stores and 4 loads on its wrong
  // path. Those stores overflow the disambiguator, so the wrong-path loads
  // are dropped. The recovery squashes them and ends the overflow, so loads
  // of the first group after it are claimed while the 32 stores still wait.
  // Four later stores on the correct path overflow it again until they leave the
  // store queue, which they do only after the long uop: the loads behind
  // them are dropped, and loads after the queue has drained are claimed. A
  // build without the disambiguator claims no load while a store is in
  // flight.
  task test_fed_overflow_rule();
    wd_tb_gen    gen = new("fed_overflow_rule");
    wd_tb_gen    wrong = new("wrong");
    int          hold;
    int          branch;
    int          new_stores;
    longint      new_stores_at;
    int          after_recovery[2];
    int          after_overflow[2];
    int          after_drain[2];
    int          counts[4] = '{0, 0, 0, 0};
    int          overflow_drops = 0;
    int          eiq_drops = 0;
    longint      recovery = -1;
    longint      hold_done = -1;
    longint      offsets_warm[$] = '{-8, -520, -1032, -1544};
    watchdog = 400000;
    gen.setup();
    warm(gen, 2, offsets_warm);

    pause(gen);
    hold = hold_commit(gen, 400);
    for (int i = 0; i < 32; i++) void'(gen.store(10 + i % 6, 2, -1024 - 8 * i));
    branch = gen.branch();
    gen.trace.insns[branch].wb_delay = 60;
    wrong.regs = gen.regs;
    wrong.pc = gen.pc;
    for (int i = 0; i < 8; i++) void'(wrong.store(10 + i % 6, 2, -1536 - 8 * i));
    for (int i = 0; i < 4; i++) void'(wrong.load(12, 2, -8 - 8 * i));
    gen.trace.wrong_path[branch] = wrong.trace.insns;
    gen.trace.mispredict[branch] = 0;

    after_recovery[0] = gen.trace.insns.size();
    for (int g = 0; g < 4; g++) begin
      void'(gen.load(12, 2, -8 - 8 * g));
      void'(gen.load(13, 8, -520 - 8 * g));
    end
    after_recovery[1] = gen.trace.insns.size();
    // The overflow is a state of the disambiguator at D+4, so a younger
    // store that overflows it before an older load's claim also drops that
    // load. Single-uop groups keep the new stores clear of those claims.
    for (int g = 0; g < 6; g++) begin
      group_from(gen, gen.trace.insns.size(), 1);
      void'(gen.addi(16, 16, 1));
    end
    new_stores = gen.trace.insns.size();
    group_from(gen, new_stores, 4);
    for (int i = 0; i < 4; i++) void'(gen.store(10 + i % 6, 2, -1792 - 8 * i));
    after_overflow[0] = gen.trace.insns.size();
    for (int g = 0; g < 4; g++) begin
      void'(gen.load(12, 2, -40 - 8 * g));
      void'(gen.load(13, 8, -552 - 8 * g));
    end
    after_overflow[1] = gen.trace.insns.size();
    pause(gen);
    after_drain[0] = gen.trace.insns.size();
    for (int g = 0; g < 4; g++) begin
      void'(gen.load(12, 2, -8 - 8 * g));
      void'(gen.load(13, 8, -520 - 8 * g));
    end
    after_drain[1] = gen.trace.insns.size();

    begin_rules(gen);
    run_program(200000);

    if (rule_recoveries.size() > 0) recovery = rule_recoveries[0];
    new_stores_at = decode_cycle(new_stores);
    foreach (rule_decoded[i]) if (rule_decoded[i].index == hold && !rule_decoded[i].wrong_path)
      hold_done = rule_decoded[i].done_cycle;
    if (recovery < 0) log.error("test", "the branch did not recover");

    foreach (rule_decoded[i]) begin
      wd_tb_uop uop = rule_decoded[i];
      int       set = -1;
      bit       expected;
      if (!uop.is_load() || !uop.claim_seen) continue;
      if (uop.wrong_path && uop.d_cycle + 4 < recovery) set = 0;
      else if (!uop.wrong_path && uop.index >= after_recovery[0] && uop.index < after_recovery[1]) set = 1;
      else if (!uop.wrong_path && uop.index >= after_overflow[0] && uop.index < after_overflow[1]) set = 2;
      else if (!uop.wrong_path && uop.index >= after_drain[0] && uop.index < after_drain[1]) set = 3;
      if (set < 0 || uop.squashed && uop.squash_cycle <= uop.d_cycle + 4) continue;
      if (!uop.pred_valid || !uop.pred.res_certain) begin
        log.error("stimulus", $sformatf("load not resolved at T2: %s", uop.describe()));
        continue;
      end
      case (set)
        0: expected = 0;
        1: expected = fed;
        2: expected = 0;
        default: expected = 1;
      endcase
      if (set == 1 && uop.d_cycle <= recovery)
        log.error("stimulus", $sformatf("load after the branch decoded before the recovery in %0d: %s",
                                        recovery, uop.describe()));
      if (set == 1 && (new_stores_at < 0 || uop.d_cycle + 4 >= new_stores_at))
        log.error("stimulus", $sformatf("load after the recovery decided in or after the decode of the new stores in %0d: %s",
                                        new_stores_at, uop.describe()));
      if (set == 2 && hold_done >= 0 && uop.d_cycle + 4 >= hold_done)
        log.error("stimulus", $sformatf("load decided after the long uop finished in %0d: %s", hold_done,
                                        uop.describe()));
      if (expected && !uop.claimed && !(track_all && stack_cache && fed)) eiq_drops++;
      else if (uop.claimed != expected)
        log.error("fed", $sformatf("%s load claimed %0d at D+4 %0d, expected %0d (recovery in %0d): %s",
                                   set == 0 ? "wrong-path" : set == 1 ? "post-recovery" :
                                   set == 2 ? "overflowed" : "drained", uop.claimed, uop.d_cycle + 4,
                                   expected, recovery, uop.describe()));
      if (fed && !uop.claimed && set inside {0, 2}) overflow_drops++;
      counts[set]++;
    end
    $display("measure: recovery in %0d, new stores decoded in %0d, long uop done in %0d; loads checked: wrong path %0d, after the recovery %0d, behind the new overflow %0d, after the drain %0d",
             recovery, new_stores_at, hold_done, counts[0], counts[1], counts[2], counts[3]);
    expect_at_least("wrong-path loads decided", counts[0], 4);
    expect_at_least("loads after the recovery", counts[1], 8);
    expect_at_least("loads behind the new overflow", counts[2], 8);
    expect_at_least("loads after the drain", counts[3], 8);
    finish_counters();
    if (longint'(counters["DROP_OVERFLOW"]) != overflow_drops)
      log.error("counters", $sformatf("DROP_OVERFLOW %0d, expected %0d", counters["DROP_OVERFLOW"],
                                      overflow_drops));
    if (longint'(counters["DROP_EIQ_FULL"]) != eiq_drops)
      log.error("counters", $sformatf("DROP_EIQ_FULL %0d, %0d loads that may be claimed were dropped",
                                      counters["DROP_EIQ_FULL"], eiq_drops));
    if (!fed) note_absent("FED");
  endtask

endclass
