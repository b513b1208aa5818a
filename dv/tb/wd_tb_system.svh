// ============================================================================
// wd_tb_system.svh  Random traffic with atomics, faults and system uops
// ============================================================================

// ============================================================================
// Reservation judge
// ============================================================================

// LR and SC of the lock lines are judged at completion against a reservation
// kept from the ports. The reservation is set when an LR performs and
// cleared by an SC, a snoop invalidation or an eviction of its line, and an
// atomic whose fill returns an L2 error (Interface Specification, section
// 6.1). An event seen while the LR or the SC is between its start grant and
// its completion may fall on either side of its perform, so both outcomes
// are legal then. An event after the last grant of the line inside that
// window counts the same way, and one before it is ordered before the
// perform.
class wd_tb_sys_judge extends wd_tb_judge;

  localparam int RES_NONE  = 0;
  localparam int RES_SET   = 1;
  localparam int RES_MAYBE = 2;

  virtual wd_tb_if vif;
  wd_tb_log        log;
  wd_tb_core       core;

  // Trace records judged here, and lines whose every fill fails
  bit              owned[int];
  bit              error_line[logic [37:0]];

  // Lock memory by physical doubleword, written only by successful SCs
  logic [63:0]     lock_value[logic [43:0]];

  // Port events by line
  longint          inval_at[logic [37:0]][$];
  longint          evict_at[logic [37:0]][$];
  longint          grant_at[logic [37:0]][$];
  longint          error_at[logic [37:0]][$];
  logic [37:0]     id_line[int];
  longint          granted_at[int];
  bit              srsp_offer_open;

  // An eviction is seen only when its notice is offered, which can be up to
  // EVICT_BOUND ready cycles after it (Interface Specification, section 7).
  // An SC that fails with no event seen waits that long for a notice of its
  // line before it is reported.
  localparam int   EVICT_BOUND = 80;
  logic [37:0]     late_line[$];
  longint          late_from[$];
  int              late_ready[$];
  string           late_text[$];
  int              sc_failed_evicted;
  int              res_evicted;
  int              sc_either_evicted;

  // Reservation as the ports show it
  int              res_state;
  logic [37:0]     res_line;
  int              res_index = -1;
  longint          res_set_at;

  // Atomics of the trace between an LR and an SC whose fill returned an L2
  // error clear the reservation. Every other fault leaves it as it was
  // (Interface Specification, section 6.1).
  bit              clear_index[int];

  // Statistics
  int              lr_checked;
  int              lr_faults;
  int              sc_success;
  int              sc_failed;
  int              sc_faults;
  int              sc_must_succeed;
  int              sc_must_fail;
  int              sc_either;

  function new(virtual wd_tb_if vif, wd_tb_log log, wd_tb_core core);
    this.vif = vif;
    this.log = log;
    this.core = core;
  endfunction

  static function bit any_in(longint events[$], longint low, longint high);
    foreach (events[i]) if (events[i] >= low && events[i] <= high) return 1;
    return 0;
  endfunction

  static function longint last_in(longint events[$], longint low, longint high);
    longint found = -1;
    foreach (events[i]) if (events[i] >= low && events[i] <= high) found = events[i];
    return found;
  endfunction

  function bit line_evicted(logic [37:0] line, longint low, longint high);
    return evict_at.exists(line) && any_in(evict_at[line], low, high);
  endfunction

  function bit line_events(logic [37:0] line, longint low, longint high);
    return inval_at.exists(line) && any_in(inval_at[line], low, high) || line_evicted(line, low, high);
  endfunction

  // --------------------------------------------------------------------------
  // Port events, with the cycle's transfers settled
  // --------------------------------------------------------------------------

  function void observe(longint cycle);
    wd_l2_req_t  req = vif.lsu_l2_req;
    wd_l2_rsp_t  rsp = vif.l2_lsu_rsp;
    wd_l2_srsp_t srsp = vif.lsu_l2_srsp;
    if (req.valid && vif.l2_lsu_req_ready && req.op inside {L2_GETS, L2_GETM})
      id_line[int'(req.id)] = req.addr[43:6];
    if (rsp.valid && rsp.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M} &&
        id_line.exists(int'(rsp.id))) begin
      logic [37:0] line = id_line[int'(rsp.id)];
      if (rsp.error && rsp.last) error_at[line].push_back(cycle);
      if (!rsp.error && !rsp.beat) grant_at[line].push_back(cycle);
    end
    if (vif.l2_lsu_snp.valid && vif.lsu_l2_snp_ready && vif.l2_lsu_snp.op == SNP_INV)
      inval_at[vif.l2_lsu_snp.line].push_back(cycle);
    if (srsp.valid && !srsp.beat && srsp.op inside {SRSP_PUTM, SRSP_EVICT} && !srsp_offer_open)
      evict_at[srsp.line].push_back(cycle);
    srsp_offer_open = srsp.valid && !vif.l2_lsu_srsp_ready;

    // Failed SCs waiting for a late eviction notice
    for (int i = late_line.size() - 1; i >= 0; i--) begin
      if (evict_at.exists(late_line[i]) && any_in(evict_at[late_line[i]], late_from[i], cycle)) begin
        sc_failed_evicted++;
      end else begin
        if (vif.l2_lsu_srsp_ready) late_ready[i]++;
        if (late_ready[i] <= EVICT_BOUND) continue;
        log.error("judge", late_text[i]);
      end
      late_line.delete(i);
      late_from.delete(i);
      late_ready.delete(i);
      late_text.delete(i);
    end
    if (vif.core_lsu_start_grant)
      foreach (core.rob[i])
        if (int'(core.rob[i].dec.rob_tag) == core.grant_tag && !core.rob[i].wrong_path)
          granted_at[core.rob[i].index] = cycle;
  endfunction

  // --------------------------------------------------------------------------
  // Completions
  // --------------------------------------------------------------------------

  function logic [63:0] lock_read(logic [43:0] paddr, int size);
    logic [63:0] raw = '0;
    for (int b = 0; b < (1 << size); b++) begin
      logic [43:0] address = paddr + 44'(b);
      logic [43:0] key = {address[43:3], 3'b000};
      logic [63:0] word = lock_value.exists(key) ? lock_value[key] : core.l2.memory.read_word(64'(key));
      raw[8*b+:8] = word[8*address[2:0]+:8];
    end
    return raw;
  endfunction

  function void lock_write(logic [43:0] paddr, int size, logic [63:0] value);
    for (int b = 0; b < (1 << size); b++) begin
      logic [43:0] address = paddr + 44'(b);
      logic [43:0] key = {address[43:3], 3'b000};
      logic [63:0] word = lock_value.exists(key) ? lock_value[key] : core.l2.memory.read_word(64'(key));
      word[8*address[2:0]+:8] = value[8*b+:8];
      lock_value[key] = word;
    end
  endfunction

  virtual function bit store_done(wd_tb_uop uop, wd_st_done_t done, longint cycle);
    logic [63:0] full;
    logic [37:0] line;
    bit          cacheable;
    if (!(uop.dec.op inside {OP_AMO, OP_LR, OP_SC})) return 0;
    cacheable = wd_tb_ptw::translate(uop.insn.address, full) && wd_tb_ptw::cacheable(full);
    line = full[43:6];

    // Atomics that the trace fixes: only their effect on the reservation
    if (!owned.exists(uop.index)) begin
      if (done.exc && cacheable && error_line.exists(line)) clear_index[uop.index] = 1;
      return 0;
    end
    if (uop.dec.op == OP_LR) judge_lr(uop, done, cycle, full[43:0]);
    else judge_sc(uop, done, cycle, full[43:0]);
    return 1;
  endfunction

  // An L2 error on the line inside the window is the atomic's own fill,
  // since nothing else fetches a lock line
  function bit take_fault(wd_tb_uop uop, wd_st_done_t done, longint start, longint cycle,
                          logic [37:0] line, int cause, string what);
    bit error = error_at.exists(line) && any_in(error_at[line], start, cycle);
    if (done.exc) begin
      if (!error || int'(done.cause) != cause || done.tval !== uop.insn.address)
        log.error("judge", $sformatf("%s fault %0d tval %h, legal only as cause %0d after an L2 error on its line (%s): %s",
                                     what, done.cause, done.tval, cause,
                                     error ? "seen" : "none seen", uop.describe()));
      uop.insn.exc_cause = int'(done.cause);
      uop.insn.exc_tval = done.tval;
      return 1;
    end
    if (error)
      log.error("judge", $sformatf("%s completed with data after an L2 error on its line in cycle %0d: %s",
                                   what, last_in(error_at[line], start, cycle), uop.describe()));
    return 0;
  endfunction

  function void judge_lr(wd_tb_uop uop, wd_st_done_t done, longint cycle, logic [43:0] paddr);
    logic [37:0] line = paddr[43:6];
    longint      start = granted_at.exists(uop.index) ? granted_at[uop.index] : -1;
    longint      fill;
    logic [63:0] expected;
    if (start < 0) log.error("judge", $sformatf("LR completed without a start grant: %s", uop.describe()));
    if (take_fault(uop, done, start, cycle, line, 5, "LR")) begin
      lr_faults++;
      res_state = RES_NONE;
      return;
    end
    expected = wd_model_atomic::extend(lock_read(paddr, uop.insn.size), uop.insn.size, 1);
    if (done.data !== expected)
      log.error("judge", $sformatf("LR data %h, lock memory holds %h: %s", done.data, expected,
                                   uop.describe()));
    else lr_checked++;
    uop.insn.rd_value = done.data;

    // The reservation, open when its line moved while the LR was in flight
    fill = grant_at.exists(line) ? last_in(grant_at[line], start, cycle) : -1;
    res_line = line;
    res_index = uop.index;
    res_set_at = cycle;
    res_state = line_events(line, fill >= 0 ? fill : start, cycle) ? RES_MAYBE : RES_SET;
  endfunction

  function void judge_sc(wd_tb_uop uop, wd_st_done_t done, longint cycle, logic [43:0] paddr);
    logic [37:0] line = paddr[43:6];
    longint      start = granted_at.exists(uop.index) ? granted_at[uop.index] : -1;
    longint      fill;
    bit          may_succeed;
    bit          may_fail;
    if (start < 0) log.error("judge", $sformatf("SC completed without a start grant: %s", uop.describe()));
    fill = grant_at.exists(line) ? last_in(grant_at[line], start, cycle) : -1;

    // Atomics of the trace between the LR and this SC
    if (res_state != RES_NONE)
      for (int index = res_index + 1; index < uop.index; index++) begin
        if (clear_index.exists(index)) res_state = RES_NONE;
      end

    // Events up to the SC's own fill, or up to its grant, come before it
    // performs; later ones may come after
    if (res_state != RES_NONE && line_events(res_line, res_set_at + 1, fill >= 0 ? fill - 1 : start)) begin
      if (line_evicted(res_line, res_set_at + 1, fill >= 0 ? fill - 1 : start)) res_evicted++;
      res_state = RES_NONE;
    end
    may_succeed = res_state != RES_NONE && res_line == line;
    may_fail = !(res_state == RES_SET && res_line == line) ||
               line_events(line, fill >= 0 ? fill : start + 1, cycle);
    if (may_succeed && may_fail && line_evicted(line, fill >= 0 ? fill : start + 1, cycle))
      sc_either_evicted++;
    if (may_succeed && may_fail) sc_either++;
    else if (may_succeed) sc_must_succeed++;
    else sc_must_fail++;

    if (take_fault(uop, done, start, cycle, line, 7, "SC")) sc_faults++;
    else if (!done.has_data || done.data > 1)
      log.error("judge", $sformatf("SC data %h: %s", done.data, uop.describe()));
    else if (done.data == 0) begin
      sc_success++;
      if (!may_succeed)
        log.error("judge", $sformatf("SC succeeded without a reservation of its line (reservation %0d on line %h from record %0d): %s",
                                     res_state, res_line, res_index, uop.describe()));
      lock_write(paddr, uop.insn.size, uop.insn.memory_value);
    end else begin
      sc_failed++;
      if (!may_fail) begin
        late_line.push_back(line);
        late_from.push_back(res_set_at + 1);
        late_ready.push_back(0);
        late_text.push_back($sformatf("SC failed in cycle %0d with the reservation set since cycle %0d, and no invalidation or eviction of its line was seen: %s",
                                      cycle, res_set_at, uop.describe()));
      end
    end
    uop.insn.rd_value = done.data;
    res_state = RES_NONE;
  endfunction

  function void finish();
    foreach (late_text[i]) log.error("judge", {late_text[i], " (run ended)"});
  endfunction

  function void report();
    $display("measure: reservations cleared by an eviction of their line %0d, SCs either way after an eviction in their window %0d, SC failures explained by a later eviction notice %0d",
             res_evicted, sc_either_evicted, sc_failed_evicted);
    $display("measure: LR checked %0d, LR faults %0d; SC success %0d, failed %0d, faulted %0d; SC must succeed %0d, must fail %0d, either %0d",
             lr_checked, lr_faults, sc_success, sc_failed, sc_faults, sc_must_succeed, sc_must_fail,
             sc_either);
  endfunction

endclass

// ============================================================================
// Test
// ============================================================================

class wd_tb_system extends wd_tb_victim;

  // Areas of the system traffic, apart from the program's own
  localparam logic [63:0] ATOMIC_AREA = wd_tb_ptw::RAM_VA + 64'h0009_0000;
  localparam logic [63:0] POOL_AREA   = wd_tb_ptw::RAM_VA + 64'h0009_1000;
  localparam logic [63:0] LOCK_AREA   = wd_tb_ptw::RAM_VA + 64'h0009_2000;
  localparam logic [63:0] ERROR_AREA  = wd_tb_ptw::RAM_VA + 64'h0009_4000;
  localparam logic [63:0] LOST_AREA   = wd_tb_ptw::RAM_VA + 64'h0009_6000;
  localparam logic [63:0] SWEEP_AREA  = wd_tb_ptw::RAM_VA + 64'h000b_0000;
  localparam logic [63:0] IO_AREA     = wd_tb_ptw::IO_VA + 64'h2000;
  localparam logic [63:0] IO_ERROR    = wd_tb_ptw::IO_VA + 64'h3000;
  localparam logic [63:0] IO_SINK     = wd_tb_ptw::IO_VA + 64'h3800;
  localparam int          ATOMIC_LINES = 16;
  localparam int          POOL_WORDS   = 32;
  localparam int          LOCK_LINES   = 4;
  localparam int          ERROR_LINES  = 4;
  localparam int          LOST_LINES   = 2;
  localparam int          IO_LINES     = 8;
  localparam int          SWEEP_PAGES  = 12;
  localparam int          SWEEP_LINES  = 10;
  localparam int          STACK_WAYS   = 4;
  localparam int          STACK_STRIDE = 2048;
  localparam int          SYSTEM_CALLS = 1200;
  localparam int          CALL_CYCLES  = 2000;
  localparam int          ALWAYS       = 1 << 30;

  // Registers of the system traffic, which the random calls never use
  localparam int          REG_OTHER   = 19;
  localparam int          REG_BASE    = 20;
  localparam int          REG_VALUE   = 21;
  localparam int          REG_POOL    = 26;
  localparam int          REG_SCRATCH = 27;
  localparam int          REG_LR      = 28;
  localparam int          REG_SC      = 29;
  localparam int          REG_SC_DATA = 30;

  wd_tb_sys_judge sys_judge;

  // Reach of the stimulus
  int             system_calls = SYSTEM_CALLS;
  int             reach[string];
  logic [63:0]    lost_addresses[$];
  int             nc_stores;
  int             satp_choice;

  // Evictions at the snoop-response port, by message and by the cache side
  // that the last access of the line was steered to
  int             putm_seen;
  int             notices_seen;
  int             stack_side_evictions;

  function new(virtual wd_tb_if vif, bit track_all, bit stack_cache, bit fed);
    super.new(vif, track_all, stack_cache, fed);
  endfunction

  virtual task dispatch(string name);
    case (name)
      "random_system":           test_random_system(0);
      "random_system_slow_walk": test_random_system(1);
      default:                   super.dispatch(name);
    endcase
  endtask

  virtual function void observe();
    logic [37:0] line;
    if (sys_judge != null && eviction_start(line)) begin
      if (vif.lsu_l2_srsp.op == SRSP_PUTM) putm_seen++;
      else notices_seen++;
      if (port_side.exists(line) && port_side[line]) stack_side_evictions++;
    end
    super.observe();
    if (sys_judge != null) sys_judge.observe(cycle);
  endfunction

  function void count(string what);
    reach[what] = reach.exists(what) ? reach[what] + 1 : 1;
  endfunction

  function void base(wd_tb_gen gen, logic [63:0] address);
    void'(gen.load_address(REG_BASE, address));
  endfunction

  // --------------------------------------------------------------------------
  // Operations
  // --------------------------------------------------------------------------

  function void operand(wd_tb_gen gen);
    if ($urandom_range(1)) void'(gen.load(REG_VALUE, REG_POOL, 8 * $urandom_range(POOL_WORDS - 1)));
    else begin
      void'(gen.lui(REG_VALUE, $urandom()));
      void'(gen.addi(REG_VALUE, REG_VALUE, longint'($urandom_range(4095)) - 2048));
    end
  endfunction

  static function string amo_function(int pick);
    string ops[9] = '{"amoswap", "amoadd", "amoxor", "amoand", "amoor", "amomin", "amomax",
                      "amominu", "amomaxu"};
    return ops[pick];
  endfunction

  // Every AMO function at both widths, aligned, on the atomic lines, and
  // loads that read back what they left
  function void random_amo(wd_tb_gen gen);
    string       op = amo_function($urandom_range(8));
    int          size = 2 + $urandom_range(1);
    int          rd = 22 + $urandom_range(3);
    logic [63:0] target = ATOMIC_AREA + 64'(64 * $urandom_range(ATOMIC_LINES - 1)) +
                          64'(8 * $urandom_range(3)) + 64'(size == 2 ? 4 * $urandom_range(1) : 0);
    operand(gen);
    base(gen, target);
    if ($urandom_range(9) == 0) begin
      int offset = size == 3 ? $urandom_range(7, 1) : 1 + 2 * $urandom_range(1);
      base(gen, target + 64'(offset));
      void'(atomic_fault(gen, "amo", {op, size == 3 ? ".d" : ".w"}, rd, REG_BASE, REG_VALUE, size, 6));
      count("amo_misaligned");
      return;
    end
    void'(gen.amo(op, rd, REG_BASE, REG_VALUE, size));
    count({op, size == 3 ? ".d" : ".w"});
    if ($urandom_range(2) == 0) void'(gen.load(REG_SCRATCH, REG_BASE, 0, size, $urandom_range(1)));
    // The result as the operand of the next one
    if ($urandom_range(3) == 0) begin
      void'(gen.amo(amo_function($urandom_range(8)), rd == 25 ? 22 : rd + 1, REG_BASE, rd, size));
      count("amo_chained");
    end
  endfunction

  function logic [63:0] lock_word(int size);
    return LOCK_AREA + 64'(64 * $urandom_range(LOCK_LINES - 1)) + 64'(8 * $urandom_range(7)) +
           64'(size == 2 ? 4 * $urandom_range(1) : 0);
  endfunction

  function int owned_lr(wd_tb_gen gen, int size);
    int entry = gen.lr(REG_LR, REG_BASE, size);
    sys_judge.owned[entry] = 1;
    return entry;
  endfunction

  function int owned_sc(wd_tb_gen gen, int rs1, int size);
    int entry;
    void'(gen.addi(REG_SC_DATA, 0, longint'($urandom_range(4095)) - 2048));
    if ($urandom_range(1)) void'(gen.lui(REG_SC_DATA, $urandom()));
    entry = gen.sc(REG_SC, rs1, REG_SC_DATA, size);
    sys_judge.owned[entry] = 1;
    return entry;
  endfunction

  // LR and SC in constrained loops, alone, to other lines and faulting
  function void random_lrsc(wd_tb_gen gen);
    int          size = 2 + $urandom_range(1);
    logic [63:0] word = lock_word(size);
    int          pick = $urandom_range(99);
    base(gen, word);
    if (pick < 36) begin
      void'(owned_lr(gen, size));
      for (int k = $urandom_range(6); k > 0; k--)
        void'(gen.alu(k % 2 ? "xor" : "add", REG_SCRATCH, REG_SCRATCH, 22 + k % 4));
      void'(owned_sc(gen, REG_BASE, size));
      void'(gen.branch());
      count("lrsc_pair");
    end else if (pick < 48) begin
      void'(owned_lr(gen, size));
      count("lr_alone");
    end else if (pick < 58) begin
      void'(owned_sc(gen, REG_BASE, size));
      count("sc_alone");
    end else if (pick < 64) begin
      random_lr_sweep_sc(gen);
    end else if (pick < 72) begin
      // Same line, other word, or another line
      logic [63:0] other = $urandom_range(1) ? {word[63:6], 6'(8 * $urandom_range(7))} : lock_word(size);
      void'(owned_lr(gen, size));
      void'(gen.load_address(REG_OTHER, {other[63:3], size == 2 ? word[2:0] : 3'b000}));
      void'(owned_sc(gen, REG_OTHER, size));
      count("sc_other_address");
    end else if (pick < 80) begin
      // An AMO between the pair leaves the reservation
      void'(owned_lr(gen, size));
      random_amo(gen);
      base(gen, word);
      void'(owned_sc(gen, REG_BASE, size));
      count("lrsc_around_amo");
    end else if (pick < 86) begin
      base(gen, word + 64'(size == 3 ? 4 : 2));
      if ($urandom_range(1)) void'(atomic_fault(gen, "lr", size == 3 ? "lr.d" : "lr.w", REG_LR, REG_BASE, 0, size, 4));
      else void'(atomic_fault(gen, "sc", size == 3 ? "sc.d" : "sc.w", REG_SC, REG_BASE, REG_SC_DATA, size, 6));
      count("lrsc_misaligned");
    end else if (pick < 92) begin
      base(gen, IO_AREA + 64'(8 * $urandom_range(8 * IO_LINES - 1)));
      if ($urandom_range(1)) void'(atomic_fault(gen, "lr", size == 3 ? "lr.d" : "lr.w", REG_LR, REG_BASE, 0, size, 5));
      else void'(atomic_fault(gen, "sc", size == 3 ? "sc.d" : "sc.w", REG_SC, REG_BASE, REG_SC_DATA, size, 7));
      count("lrsc_noncacheable");
    end else begin
      base(gen, ERROR_AREA + 64'(64 * $urandom_range(ERROR_LINES - 1)) + 64'(8 * $urandom_range(7)));
      void'(gen.atomic_l2_error("lr", "lr", REG_LR, REG_BASE, 0, size));
      count("lr_l2_error");
    end
  endfunction

  // Device loads and stores, aligned and not, and reads the L2 fails
  function void random_nc(wd_tb_gen gen);
    int          size = $urandom_range(3);
    int          pick = $urandom_range(99);
    logic [63:0] address = IO_AREA + 64'(8 * $urandom_range(8 * IO_LINES - 1)) +
                           64'((1 << size) * $urandom_range(8 / (1 << size) - 1));
    bit          misaligned = size > 0 && $urandom_range(5) == 0;
    if (misaligned) address += 64'($urandom_range((1 << size) - 1, 1));
    base(gen, {address[63:6], 6'h00});
    if (pick < 45) begin
      if (misaligned) void'(gen.load_fault(REG_SCRATCH, REG_BASE, address[5:0], 5, size));
      else void'(gen.load(REG_SCRATCH, REG_BASE, address[5:0], size, $urandom_range(1)));
      count(misaligned ? "nc_load_misaligned" : "nc_load");
    end else if (pick < 85) begin
      operand(gen);
      base(gen, {address[63:6], 6'h00});
      if (misaligned) void'(gen.store_fault(REG_VALUE, REG_BASE, address[5:0], 7, size));
      else begin
        void'(gen.store(REG_VALUE, REG_BASE, address[5:0], size));
        nc_stores++;
      end
      count(misaligned ? "nc_store_misaligned" : "nc_store");
    end else if (pick < 93) begin
      base(gen, IO_ERROR + 64'(64 * $urandom_range(1)));
      void'(gen.load_fault(REG_SCRATCH, REG_BASE, 8 * $urandom_range(7), 5, 3));
      count("nc_load_l2_error");
    end else begin
      // A write acknowledged with an error, to a doubleword never read
      operand(gen);
      base(gen, IO_SINK);
      nc_stores++;
      nc_ack_error[nc_stores] = 1;
      void'(gen.store_fault(REG_VALUE, REG_BASE, 0, 7, 3));
      count("nc_store_l2_error");
    end
  endfunction

  // Loads, stores and AMOs in the fault window
  function void random_fault(wd_tb_gen gen);
    int          page = $urandom_range(wd_tb_ptw::FAULT_PAGES - 1);
    logic [63:0] address = wd_tb_ptw::FAULT_VA + 64'(4096 * page) + 64'(8 * $urandom_range(511));
    int          pick = $urandom_range(2);
    int          load_cause = wd_tb_ptw::fault_cause(page, 0);
    int          store_cause = wd_tb_ptw::fault_cause(page, 1);
    base(gen, address);
    if (pick == 0) begin
      if (load_cause < 0) void'(gen.load(REG_SCRATCH, REG_BASE, 0));
      else void'(gen.load_fault(REG_SCRATCH, REG_BASE, 0, load_cause));
      count(load_cause == 5 ? "access_fault_load" : load_cause < 0 ? "fault_page_load_ok" : "page_fault_load");
    end else if (pick == 1) begin
      void'(gen.store_fault(22, REG_BASE, 0, store_cause));
      count(store_cause == 7 ? "access_fault_store" : "page_fault_store");
    end else begin
      void'(atomic_fault(gen, "amo", "amoadd.d", 22, REG_BASE, 23, 3, store_cause));
      count(store_cause == 7 ? "access_fault_amo" : "page_fault_amo");
    end
  endfunction

  // Line k of the sweep area in the data-cache set of lock line set
  function logic [63:0] sweep_line(int set, int k);
    return SWEEP_AREA + 64'(4096 * (k % SWEEP_PAGES)) + 64'(64 * set);
  endfunction

  // More lines of a lock line's data-cache set than it has ways, loaded and
  // stored back to back, so that the set's fills evict lock, atomic and
  // sweep lines, clean and dirty. The first two doublewords of each line
  // are stored and read again, so that data lost by an eviction reaches a
  // load.
  function void random_sweep(wd_tb_gen gen);
    int set = $urandom_range(LOCK_LINES - 1);
    int first = $urandom_range(SWEEP_PAGES - 1);
    operand(gen);
    for (int k = 0; k < SWEEP_LINES; k++) begin
      int offset = 8 * $urandom_range(1);
      base(gen, sweep_line(set, first + k));
      if ($urandom_range(2) == 0) void'(gen.store(REG_VALUE, REG_BASE, offset));
      else void'(gen.load(REG_SCRATCH, REG_BASE, offset));
    end
    count("set_sweep");
  endfunction

  // An LR, then a sweep of its set in which each load waits for the one
  // before, so that the sweep outlasts the reservation hold and its fills
  // can take the reserved line before the SC
  function void random_lr_sweep_sc(wd_tb_gen gen);
    int          size = 2 + $urandom_range(1);
    logic [63:0] word = lock_word(size);
    int          set = int'(word[7:6]);
    int          first = $urandom_range(SWEEP_PAGES - 1);
    base(gen, word);
    void'(owned_lr(gen, size));
    void'(gen.alu("sub", REG_SCRATCH, REG_LR, REG_LR));
    for (int k = 0; k < SWEEP_LINES; k++) begin
      void'(gen.load_address(REG_OTHER, sweep_line(set, first + k)));
      void'(gen.alu("add", REG_OTHER, REG_OTHER, REG_SCRATCH));
      void'(gen.load(REG_SCRATCH, REG_OTHER, 8 * $urandom_range(1)));
      void'(gen.alu("sub", REG_SCRATCH, REG_SCRATCH, REG_SCRATCH));
    end
    void'(owned_sc(gen, REG_BASE, size));
    count("lr_sweep_sc");
  endfunction

  // Lines 2 KB apart through s0, more than a stack-cache set has ways, half
  // of them stored. One of them is read through another base on the way, so
  // it moves to the data cache and back. s0 is a copy of sp between calls.
  function void random_stack_sweep(wd_tb_gen gen);
    int offset = 64 * $urandom_range(31) + 8 * $urandom_range(7);
    int moved = $urandom_range(STACK_WAYS + 2);
    void'(gen.addi(8, 2, offset - STACK_STRIDE));
    for (int k = 0; k < STACK_WAYS + 3; k++) begin
      if (k > 0) void'(gen.addi(8, 8, -STACK_STRIDE));
      if ($urandom_range(1)) void'(gen.store(REG_SCRATCH, 8, 0));
      else void'(gen.load(REG_SCRATCH, 8, 0));
      if (k == moved) begin
        void'(gen.addi(REG_OTHER, 8, 0));
        void'(gen.load(REG_SCRATCH, REG_OTHER, 0));
        void'(gen.load(REG_SCRATCH, 8, 0));
      end
    end
    void'(gen.addi(8, 2, 0));
    count("stack_sweep");
  endfunction

  // Fills that the L2 always fails: loads and AMOs trap, stores are dropped
  function void random_l2_error(wd_tb_gen gen);
    int pick = $urandom_range(9);
    if (pick < 5) begin
      base(gen, ERROR_AREA + 64'(64 * $urandom_range(ERROR_LINES - 1)));
      void'(gen.load_fault(REG_SCRATCH, REG_BASE, 8 * $urandom_range(7), 5, 3));
      count("load_l2_error");
    end else if (pick < 8) begin
      base(gen, ERROR_AREA + 64'(64 * $urandom_range(ERROR_LINES - 1)) + 64'(8 * $urandom_range(7)));
      void'(gen.atomic_l2_error("amo", $urandom_range(1) ? "amoadd" : "amoswap", 22, REG_BASE, 23,
                                2 + $urandom_range(1)));
      count("amo_l2_error");
    end else begin
      logic [63:0] address = LOST_AREA + 64'(64 * $urandom_range(LOST_LINES - 1)) + 64'(8 * $urandom_range(7));
      base(gen, address);
      void'(gen.store_lost(22, REG_BASE, 0));
      lost_addresses.push_back(address + RAM_OFFSET);
      count("store_l2_error");
    end
  endfunction

  // satp writes keep the default mappings, which no ASID or mode changes
  function void random_tlbsys(wd_tb_gen gen);
    if ($urandom_range(1)) begin
      wd_satp_mode_e modes[3] = '{SATP_SV39, SATP_SV39, SATP_SV48};
      int            asids[3] = '{1, 2, 3};
      satp_choice = (satp_choice + 1 + $urandom_range(1)) % 3;
      void'(write_satp(gen, modes[satp_choice], asids[satp_choice]));
      count("satp_write");
    end else begin
      int rs1 = $urandom_range(1) ? REG_BASE : 0;
      int rs2 = $urandom_range(1) ? 23 : 0;
      void'(sfence_vma(gen, rs1, rs2));
      count("sfence_vma");
    end
  endfunction

  function void system_op(wd_tb_gen gen);
    int pick = $urandom_range(99);
    if (pick < 20) random_amo(gen);
    else if (pick < 41) random_lrsc(gen);
    else if (pick < 56) random_nc(gen);
    else if (pick < 67) random_fault(gen);
    else if (pick < 78) random_l2_error(gen);
    else if (pick < 84) random_tlbsys(gen);
    else if (pick < 89) random_sweep(gen);
    else if (pick < 93) random_stack_sweep(gen);
    else begin
      base(gen, ATOMIC_AREA + 64'(64 * $urandom_range(ATOMIC_LINES - 1)));
      void'(gen.load(REG_SCRATCH, REG_BASE, 8 * $urandom_range(7)));
      count("atomic_line_load");
    end
  endfunction

  // --------------------------------------------------------------------------
  // Program
  // --------------------------------------------------------------------------

  function void system_program(wd_tb_gen gen);
    gen.setup();
    for (int i = 0; i < ATOMIC_LINES * 8; i++)
      seed_word(gen, ATOMIC_AREA + 64'(8 * i), {32'($urandom()), 32'($urandom())});
    for (int i = 0; i < POOL_WORDS; i++)
      seed_word(gen, POOL_AREA + 64'(8 * i), {32'($urandom()), 32'($urandom())} >> (8 * (i % 8)));
    for (int i = 0; i < LOCK_LINES * 8; i++) begin
      logic [63:0] value = {32'($urandom()), 32'($urandom())};
      seed_word(gen, LOCK_AREA + 64'(8 * i), value);
      sys_judge.lock_value[44'(LOCK_AREA + RAM_OFFSET + 64'(8 * i))] = value;
    end
    for (int set = 0; set < LOCK_LINES; set++)
      for (int k = 0; k < SWEEP_PAGES; k++)
        for (int i = 0; i < 8; i++)
          seed_word(gen, sweep_line(set, k) + 64'(8 * i), {32'($urandom()), 32'($urandom())});
    for (int i = 0; i < IO_LINES * 8; i++)
      seed_word(gen, IO_AREA + 64'(8 * i), {32'($urandom()), 32'($urandom())});
    for (int i = 0; i < 16; i++) seed_word(gen, IO_ERROR + 64'(8 * i), {32'($urandom()), 32'($urandom())});
    for (int page = 0; page < wd_tb_ptw::FAULT_PAGES; page++)
      if (wd_tb_ptw::fault_cause(page, 0) < 0) seed(gen, wd_tb_ptw::FAULT_VA + 64'(4096 * page), 4096);
    void'(gen.load_address(REG_POOL, POOL_AREA));
    for (int r = 22; r <= 25; r++) void'(gen.addi(r, 0, 16 * r));
    void'(gen.addi(REG_SCRATCH, 0, 1));
    void'(gen.addi(REG_SC_DATA, 0, 1));
    for (int i = 0; i < system_calls; i++) begin
      gen.random_call(0);
      for (int k = $urandom_range(3); k > 0; k--) system_op(gen);
    end
  endfunction

  function void plan_errors();
    for (int i = 0; i < ERROR_LINES; i++) begin
      logic [37:0] line = line_of(ERROR_AREA + 64'(64 * i));
      l2.error_count[line] = ALWAYS;
      sys_judge.error_line[line] = 1;
    end
    for (int i = 0; i < LOST_LINES; i++) l2.error_count[line_of(LOST_AREA + 64'(64 * i))] = ALWAYS;
    for (int i = 0; i < 2; i++) l2.error_count[line_of(IO_ERROR + 64'(64 * i))] = ALWAYS;
    // Upgrades of the lock lines from S fail now and then
    for (int i = 0; i < LOCK_LINES; i++)
      l2.upgrade_error_count[line_of(LOCK_AREA + 64'(64 * i))] = $urandom_range(2);
  endfunction

  // --------------------------------------------------------------------------
  // Reach
  // --------------------------------------------------------------------------

  // The default seed must draw every kind, and other seeds only print theirs
  function void report_reach(bit required);
    string kinds[$] = '{"lrsc_pair", "lr_alone", "sc_alone", "sc_other_address", "lrsc_around_amo",
                        "lrsc_misaligned", "lrsc_noncacheable", "lr_l2_error", "amo_chained",
                        "amo_misaligned", "amo_l2_error", "nc_load", "nc_load_misaligned", "nc_store",
                        "nc_store_misaligned", "nc_load_l2_error", "nc_store_l2_error",
                        "access_fault_load", "page_fault_load", "fault_page_load_ok",
                        "access_fault_store", "page_fault_store", "access_fault_amo",
                        "page_fault_amo", "load_l2_error", "store_l2_error", "satp_write",
                        "sfence_vma", "atomic_line_load", "set_sweep", "lr_sweep_sc",
                        "stack_sweep"};
    string counts = "";
    string missing = "";
    int    reached = 0;
    for (int i = 0; i < 9; i++) begin
      kinds.push_back({amo_function(i), ".w"});
      kinds.push_back({amo_function(i), ".d"});
    end
    foreach (kinds[i]) begin
      int drawn = reach.exists(kinds[i]) ? reach[kinds[i]] : 0;
      counts = {counts, $sformatf(" %s %0d", kinds[i], drawn)};
      if (drawn > 0) reached++;
      else missing = {missing, " ", kinds[i]};
    end
    $display("measure: system uops in %0d calls:%s", system_calls, counts);
    measure("random_system_kinds", $sformatf("%0d of %0d", reached, kinds.size()));
    if (reached < kinds.size())
      $display("measure: system uop kinds not drawn:%s", missing);
    if (required && reached < kinds.size())
      log.error("test", $sformatf("default seed drew %0d of %0d system uop kinds, missing:%s", reached,
                                  kinds.size(), missing));
  endfunction

  // Evictions seen, and the SC outcomes that an eviction of the reserved
  // line decided. The default seed must reach the judge's eviction rule, and
  // with the stack cache built must evict and move stack-side lines.
  function void report_evictions(bit required);
    int lock_evictions = 0;
    int decided = sys_judge.res_evicted + sys_judge.sc_either_evicted + sys_judge.sc_failed_evicted;
    for (int i = 0; i < LOCK_LINES; i++) begin
      logic [37:0] line = line_of(LOCK_AREA + 64'(64 * i));
      if (l2.line_evictions.exists(line)) lock_evictions += l2.line_evictions[line];
    end
    measure("random_system_evictions",
            $sformatf("%0d (PutM %0d, notices %0d), lock lines %0d, SC outcomes decided by an eviction %0d, stack side %0d, moves %0d",
                      putm_seen + notices_seen, putm_seen, notices_seen, lock_evictions, decided,
                      stack_side_evictions, port_migrations));
    if (!required) return;
    expect_at_least("SC outcomes decided by an eviction of the reserved line", decided, 1);
    if (stack_cache) begin
      expect_at_least("evictions of stack-side lines", stack_side_evictions, 1);
      expect_at_least("moves between the caches", port_migrations, 1);
    end
  endfunction

  // With slow_walk the page walker answers 10 to 80 cycles after a request
  // and is ready in three cycles of ten, so that many loads wait for walks
  // and misses while atomics are granted their lines in M. The run then has
  // half the calls, which keeps it inside the test time-out.
  task test_random_system(bit slow_walk);
    wd_tb_gen    gen = new("random_system");
    logic [63:0] value;
    int          seed;
    bit          required;
    if (slow_walk) system_calls = SYSTEM_CALLS / 2;
    void'($value$plusargs("SYSTEM_CALLS=%d", system_calls));
    watchdog = longint'(CALL_CYCLES) * system_calls + 600000;
    gen.amo_pct = 2;
    gen.sfence_pct = 1;
    sys_judge = new(vif, log, core);
    core.judge = sys_judge;
    system_program(gen);
    start_block();
    busy_system(1);
    if (slow_walk) begin
      ptw.min_latency = 10;
      ptw.max_latency = 80;
      ptw.ready_percent = 30;
    end
    l2.race_hint_pct = 30;
    l2.pregrant_upgrade_pct = 8;
    l2.pregrant_pct = 8;
    void'($value$plusargs("PREGRANT_UPGRADE_PCT=%d", l2.pregrant_upgrade_pct));
    void'($value$plusargs("PREGRANT_PCT=%d", l2.pregrant_pct));
    begin
      string state = process::self().get_randstate();
      core.commit_on_result = $urandom_range(1);
      process::self().set_randstate(state);
    end
    load_program(gen.trace);
    plan_errors();
    clear_port_counts();
    port_watch = 1;
    run_program(longint'(CALL_CYCLES) * system_calls + 500000);
    repeat (2 * sys_judge.EVICT_BOUND) step();
    port_watch = 0;
    sys_judge.finish();
    $display("measure: commit in the result cycle %0d", core.commit_on_result);

    // The reach of the default seed is required of the plain run only
    required = !slow_walk && !$value$plusargs("SEED=%d", seed);
    report_reach(required);
    sys_judge.report();
    report_evictions(required);
    l2.report_offer("random_system");
    $display("measure: L2 errors sent %0d, upgrade races %0d, snoops before a grant %0d (%0d of them upgrades), traps %0d, exceptions checked %0d",
             l2.errors_sent, l2.races, l2.pregrant_snoops, l2.pregrant_upgrades, core.traps,
             core.exceptions_checked);
    expect_at_least("uops committed", core.committed, gen.trace.insns.size() / 2);
    expect_at_least("LR results checked", sys_judge.lr_checked, 1);
    expect_at_least("SC completions judged", sys_judge.sc_success + sys_judge.sc_failed, 1);

    // Dropped stores leave the bus error pending, at one of their addresses
    read_register(8'h10, value);
    if (value[0] !== (lost_addresses.size() > 0))
      log.error("buserr", $sformatf("BUSERR_STATUS reads %h after %0d dropped stores", value,
                                    lost_addresses.size()));
    if (lost_addresses.size() > 0) begin
      bit found = 0;
      read_register(8'h18, value);
      foreach (lost_addresses[i]) if (value[43:0] == lost_addresses[i][43:0]) found = 1;
      if (!found) log.error("buserr", $sformatf("BUSERR_ADDR reads %h, no dropped store was there", value));
      if (!vif.lsu_core_buserr_irq) log.error("buserr", "bus-error interrupt not raised");
    end
    read_counters();
    report_counters();
  endtask

endclass
