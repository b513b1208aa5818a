// ============================================================================
// wd_tb_env.svh  Test environment, clocking loop and verdicts
// ============================================================================

class wd_tb_env;

  virtual wd_tb_if vif;
  wd_tb_log        log;
  wd_tb_core       core;
  wd_tb_l2         l2;
  wd_tb_ptw        ptw;
  bit              track_all;
  bit              stack_cache;
  bit              fed;

  longint          cycle;
  bit              in_reset;
  bit              first_after_reset;
  longint          watchdog = 200000;
  int              stall_limit = 5000;

  // Counter snapshot
  logic [63:0]     counters[string];

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    this.vif = vif;
    this.track_all = track_all;
    this.stack_cache = stack_cache;
    this.fed = fed;
    log = new();
    core = new(vif, log, track_all, fed);
    core.stack_cache = stack_cache;
    l2 = new(vif, log);
    ptw = new(vif, log);
    ptw.l2 = l2;
  endfunction

  // --------------------------------------------------------------------------
  // Clocking
  // --------------------------------------------------------------------------

  function void drive_idle();
    vif.core_lsu_dec_valid_d = 0;
    vif.core_lsu_dec_uop_d   = '0;
    vif.core_lsu_wb          = '0;
    vif.core_lsu_ld_issue    = '0;
    vif.core_lsu_st_issue    = '0;
    vif.core_lsu_commit      = '0;
    vif.core_lsu_recover     = '0;
    vif.core_lsu_flush       = '0;
    vif.core_lsu_start_grant = 0;
    vif.core_lsu_sfence      = '0;
    vif.core_lsu_reg_req     = '0;
    vif.ptw_lsu_req_ready    = 0;
    vif.ptw_lsu_rsp          = '0;
    vif.l2_lsu_req_ready     = 0;
    vif.l2_lsu_snp           = '0;
    vif.l2_lsu_srsp_ready    = 0;
    vif.l2_lsu_rsp           = '0;
    vif.l2_lsu_ack_ready     = 0;
  endfunction

  function void set_system();
    vif.core_lsu_sys = core.system;
    wd_tb_ptw::satp = core.system.satp;
  endfunction

  // Tests may alter the L2 model's response of this cycle
  virtual function void adjust_l2_response(longint cycle);
  endfunction

  // Tests may alter what the core model drives in this cycle
  virtual function void adjust_core_drive(longint cycle);
  endfunction

  // Every ready and valid output is low during reset
  function void check_reset_outputs();
    string high = "";
    if (vif.lsu_core_dec_ready_d) high = {high, " dec_ready"};
    if (vif.lsu_core_ld_issue_ready != '0) high = {high, " ld_issue_ready"};
    if (vif.lsu_core_st_issue_ready) high = {high, " st_issue_ready"};
    if (vif.lsu_core_st_done.valid) high = {high, " st_done"};
    if (vif.lsu_core_replay.valid) high = {high, " replay"};
    if (vif.lsu_core_start_req.valid) high = {high, " start_req"};
    if (vif.lsu_core_sfence_done) high = {high, " sfence_done"};
    if (vif.lsu_core_reg_rsp.valid) high = {high, " reg_rsp"};
    if (vif.lsu_core_buserr_irq) high = {high, " buserr_irq"};
    if (vif.lsu_ptw_req.valid) high = {high, " ptw_req"};
    if (vif.lsu_l2_req.valid) high = {high, " l2_req"};
    if (vif.lsu_l2_snp_ready) high = {high, " l2_snp_ready"};
    if (vif.lsu_l2_srsp.valid) high = {high, " l2_srsp"};
    if (vif.lsu_l2_rsp_ready) high = {high, " l2_rsp_ready"};
    if (vif.lsu_l2_ack.valid) high = {high, " l2_ack"};
    foreach (vif.lsu_core_result[i]) if (vif.lsu_core_result[i].valid) high = {high, " result"};
    foreach (vif.lsu_core_elim_t2[i]) if (vif.lsu_core_elim_t2[i].valid) high = {high, " elim"};
    foreach (vif.lsu_core_claim_d4[i]) if (vif.lsu_core_claim_d4[i].valid) high = {high, " claim"};
    if (high != "") log.error("reset", {"high during reset:", high});
  endfunction

  task step();
    @(posedge vif.clk_i);
    #1;
    cycle++;
    log.cycle = cycle;
    if (in_reset) drive_idle();
    else begin
      core.drive(cycle);
      adjust_core_drive(cycle);
      for (int i = core.snoop_due.size() - 1; i >= 0; i--) begin
        if (core.snoop_due[i] > cycle) continue;
        l2.inject_snoop(core.snoop_due_line[i], core.snoop_due_down[i] ? SNP_DOWN : SNP_INV);
        core.snoop_due.delete(i);
        core.snoop_due_line.delete(i);
        core.snoop_due_down.delete(i);
      end
      l2.drive(cycle);
      adjust_l2_response(cycle);
      ptw.drive(cycle);
    end
    // After the core, so that a satp write shows with its request
    set_system();
    #6;
    if (!vif.rst_ni) check_reset_outputs();
    else if (!in_reset) begin
      if (first_after_reset && !vif.lsu_core_dec_ready_d && vif.core_lsu_dec_valid_d)
        log.error("reset", "decode not ready in the first cycle after reset");
      first_after_reset = 0;
      observe();
      core.sample(cycle);
      l2.sample(cycle);
      ptw.sample(cycle);
    end
  endtask

  // Port monitors of a test class, called with the cycle's transfers settled
  virtual function void observe();
  endfunction

  // Asserted asynchronously mid-cycle, released just after a clock edge
  task reset_block(int cycles);
    @(posedge vif.clk_i);
    #3;
    vif.rst_ni = 0;
    in_reset = 1;
    drive_idle();
    repeat (cycles) step();
    @(posedge vif.clk_i);
    #1;
    vif.rst_ni = 1;
    cycle++;
    log.cycle = cycle;
    #6;
    check_reset_outputs();
    in_reset = 0;
    first_after_reset = 1;
    core.reset_state();
    l2.reset();
    ptw.reset();
  endtask

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  task read_register(logic [7:0] address, output logic [63:0] value);
    core.reg_request = '{valid: 1, write: 0, addr: address, wdata: '0};
    core.reg_read_pending = 1;
    core.reg_read_done = 0;
    for (int i = 0; i < 8 && !core.reg_read_done; i++) step();
    if (!core.reg_read_done) log.error("regs", $sformatf("no read response at offset %h", address));
    value = core.reg_read_data;
    core.reg_read_pending = 0;
  endtask

  task write_register(logic [7:0] address, logic [63:0] value);
    core.reg_request = '{valid: 1, write: 1, addr: address, wdata: value};
    step();
  endtask

  task read_counters();
    string       names[24] = '{"CTRL", "CONFIG", "BUSERR_STATUS", "BUSERR_ADDR", "LD_ALL",
                               "LD_ALL_EARLY", "LD_ALL_UNKNOWN", "LD_ALL_PENDING",
                               "LD_ALL_UNTRACKED", "LD_SP", "LD_SP_EARLY", "LD_SP_UNKNOWN",
                               "LD_SP_PENDING", "CLAIM", "DROP_UTLB_MISS", "DROP_FAULT",
                               "DROP_CROSS", "DROP_NONCACHE", "DROP_UNRESOLVED", "DROP_OVERLAP",
                               "DROP_OVERFLOW", "DROP_EIQ_FULL", "DROP_HOLDOFF", "DROP_DISABLED"};
    logic [7:0]  offsets[24] = '{8'h00, 8'h08, 8'h10, 8'h18, 8'h40, 8'h48, 8'h50, 8'h58, 8'h60,
                                 8'h68, 8'h70, 8'h78, 8'h80, 8'h88, 8'h90, 8'h98, 8'hA0, 8'hA8,
                                 8'hB0, 8'hB8, 8'hC0, 8'hC8, 8'hD0, 8'hD8};
    logic [63:0] value;
    foreach (names[i]) begin
      read_register(offsets[i], value);
      counters[names[i]] = value;
    end
  endtask

  // --------------------------------------------------------------------------
  // Runs
  // --------------------------------------------------------------------------

  task start_block();
    vif.rst_ni = 1;
    drive_idle();
    #2;
    vif.rst_ni = 0;
    in_reset = 1;
    repeat (4) step();
    @(posedge vif.clk_i);
    #1;
    vif.rst_ni = 1;
    cycle++;
    #6;
    in_reset = 0;
    first_after_reset = 1;
  endtask

  function void load_program(wd_tb_trace trace);
    string path;
    if ($value$plusargs("SAVE_TRACE=%s", path)) trace.save(path);
    core.stack_cache = stack_cache;
    l2.core = core;
    core.start(trace);
    l2.memory = new();
    copy_image(trace);
    core.l2 = l2;
    l2.plan_agent(trace);
  endfunction

  // Initial memory goes to the L2 at its physical addresses
  function void copy_image(wd_tb_trace trace);
    logic [63:0] paddr;
    logic [63:0] address;
    if (trace.initial_memory.first_word(address)) begin
      do begin
        if (wd_tb_ptw::translate(address, paddr))
          l2.memory.write_word(paddr, trace.initial_memory.read_word(address));
      end while (trace.initial_memory.next_word(address));
    end
  endfunction

  // Runs the loaded trace to its end; returns 0 on a watchdog or stall
  task run_program(longint limit);
    longint start = cycle;
    core.last_commit_cycle = cycle;
    while (!core.finished()) begin
      step();
      if (cycle - start > limit) begin
        log.error("watchdog", $sformatf("trace not finished after %0d cycles (%0d of %0d decoded)",
                                        limit, core.next_index, core.trace.insns.size()));
        return;
      end
      if (cycle - core.last_commit_cycle > stall_limit) begin
        log.error("watchdog", $sformatf("no commit for %0d cycles, oldest %s", stall_limit,
                                        core.rob.size() > 0 ? core.rob[0].describe() : "none"));
        return;
      end
    end
    repeat (50) step();
  endtask

  // --------------------------------------------------------------------------
  // Measurements
  // --------------------------------------------------------------------------

  function real percent(longint part, longint whole);
    return whole == 0 ? 0.0 : 100.0 * real'(part) / real'(whole);
  endfunction

  function void check_range(string name, longint low, longint high);
    longint value = longint'(counters[name]);
    if (value < low || value > high)
      log.error("counters", $sformatf("%s is %0d, model gives %0d to %0d", name, value, low, high));
  endfunction

  function void report_counters();
    longint maybe = core.model_maybe_squashed;
    longint drops = 0;
    string  causes[10] = '{"DROP_UTLB_MISS", "DROP_FAULT", "DROP_CROSS", "DROP_NONCACHE",
                           "DROP_UNRESOLVED", "DROP_OVERLAP", "DROP_OVERFLOW", "DROP_EIQ_FULL",
                           "DROP_HOLDOFF", "DROP_DISABLED"};

    check_range("LD_ALL", core.model_ld_all[0], core.model_ld_all[0] + maybe);
    check_range("LD_ALL_EARLY", core.model_ld_early[0],
                core.model_ld_early[0] + core.model_ld_early[1] + maybe);
    check_range("LD_SP", core.model_sp[0], core.model_sp[0] + maybe);
    check_range("LD_SP_EARLY", core.model_sp_early[0],
                core.model_sp_early[0] + core.model_sp_early[1] + maybe);
    if (!track_all) check_range("LD_ALL_UNTRACKED", core.model_ld_untracked[0],
                                core.model_ld_untracked[0] + maybe);
    else check_range("LD_ALL_UNTRACKED", 0, 0);
    check_range("CLAIM", core.claims, core.claims + maybe);
    check_range("DROP_CROSS", core.model_cross[0], core.model_cross[0] + core.model_cross[1] + maybe);
    check_range("DROP_HOLDOFF", core.model_holdoff[0],
                core.model_holdoff[0] + core.model_holdoff[1] + maybe);
    if (core.early_enabled) check_range("DROP_DISABLED", 0, 0);
    foreach (causes[i]) drops += longint'(counters[causes[i]]);
    if (longint'(counters["CLAIM"]) + drops > longint'(counters["LD_ALL_EARLY"]))
      log.error("counters", "more claims and drops than loads resolved early");
    if (longint'(counters["LD_ALL_EARLY"]) + longint'(counters["LD_ALL_UNKNOWN"]) +
        longint'(counters["LD_ALL_PENDING"]) + longint'(counters["LD_ALL_UNTRACKED"]) !=
        longint'(counters["LD_ALL"]))
      log.error("counters", "load causes do not add up to LD_ALL");

    $display("measure: loads %0d, resolved early %0d (%0.1f%%), base unknown %0d, pending %0d, untracked %0d",
             counters["LD_ALL"], counters["LD_ALL_EARLY"],
             percent(counters["LD_ALL_EARLY"], counters["LD_ALL"]), counters["LD_ALL_UNKNOWN"],
             counters["LD_ALL_PENDING"], counters["LD_ALL_UNTRACKED"]);
    $display("measure: sp-based loads %0d, resolved early %0d (%0.1f%%), sp unknown %0d, pending %0d",
             counters["LD_SP"], counters["LD_SP_EARLY"],
             percent(counters["LD_SP_EARLY"], counters["LD_SP"]), counters["LD_SP_UNKNOWN"],
             counters["LD_SP_PENDING"]);
    $display("measure: model loads %0d (+%0d squashed at T2), early %0d sure + %0d timing-dependent, sp %0d, sp early %0d + %0d",
             core.model_ld_all[0], maybe, core.model_ld_early[0], core.model_ld_early[1],
             core.model_sp[0], core.model_sp_early[0], core.model_sp_early[1]);
    $display("measure: claimed %0d of %0d resolved (%0.1f%%), port reports %0d",
             counters["CLAIM"], counters["LD_ALL_EARLY"],
             percent(counters["CLAIM"], counters["LD_ALL_EARLY"]), core.claims);
    foreach (causes[i])
      $display("measure:   %-16s %0d", causes[i], counters[causes[i]]);
    $display("measure: claimed results by D+6 %0d, later %0d", core.early_by_d6, core.early_late);
    $display("measure: snoops answered %0d, worst %0d cycles; grants %0d, evictions %0d",
             l2.snoops_answered, l2.worst_snoop, l2.grants, l2.evictions);
    $display("measure: second agent: %0d shared lines, %0d doubleword writes, %0d lines taken from this L1 by an invalidation, %0d downgrades of M lines, %0d lines of data checked, %0d loads checked against its writes",
             l2.shared_lines.size(), l2.agent_writes, l2.agent_lines_taken, l2.downgrades_m,
             l2.lines_checked, core.agent_loads);
    $display("measure: committed %0d uops, %0d loads; %0d recoveries, %0d flushes, %0d replays, %0d eliminated",
             core.committed, core.loads_committed, core.recoveries, core.flushes, core.replays,
             core.eliminations);
  endfunction

  function void verdict(string name);
    if (log.errors == 0) $display("TEST %s PASS", name);
    else $display("TEST %s FAIL %s (%0d errors)", name, log.first_error, log.errors);
  endfunction

endclass
