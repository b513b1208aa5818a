// ============================================================================
// wd_tb_l2.svh  L2 model with directory and a second agent
// ============================================================================

typedef struct {
  wd_l2_rsp_op_e op;
  logic [4:0]    id;
  logic [43:0]   line;
  logic [511:0]  data;
  logic [63:0]   nc_data;
  bit            error;
  longint        ready_at;
  int            beats;
  bit            data_read;
  bit            behind_snoop;
} wd_tb_l2_rsp_t;

typedef struct {
  logic [37:0]    line;
  wd_l2_snp_op_e  op;
  longint         accepted;
  longint         offered;
  int             stalls;
  bit             write;
  int             inval_id;
  bit             pre_grant;
  wd_mesi_e       prior;
  // Wait as the L2 sees it, from the first offer
  longint         offer_start;
  int             offer_skipped;
  bit             held;
  string          held_reason;
  int             refused;
  int             refused_grant;
  int             refused_evict;
  int             refused_open;
  int             refused_hold;
} wd_tb_l2_snoop_t;

// A span in which a hold of the line is possible, as the ports show it
typedef enum int {
  WINDOW_LOAD,
  WINDOW_ATOMIC,
  WINDOW_RESERVE
} wd_tb_window_e;

typedef struct {
  wd_tb_uop      uop;
  logic [37:0]   line;
  longint        start;
  wd_tb_window_e kind;
} wd_tb_l2_window_t;

class wd_tb_l2;

  virtual wd_tb_if vif;
  wd_tb_log        log;
  wd_model_mem     memory;
  wd_tb_core       core;

  // Knobs
  int              min_latency    = 4;
  int              max_latency    = 24;
  int              req_ready_pct  = 85;
  int              srsp_ready_pct = 85;
  int              ack_ready_pct  = 85;
  int              snoop_pct      = 2;
  int              snoop_free_pct = 20;
  int              grant_e_pct    = 70;
  int              burst_pct      = 0;
  int              evict_ack_min  = 0;
  int              write_pct      = 60;
  int              down_m_pct     = 50;
  int              getm_extra     = 0;
  int              race_hint_pct  = 0;
  // Share of taken requests whose line the second agent writes before the
  // grant, with an invalidation ordered ahead of it: upgrades (a GetM while
  // the directory lists this L1 in S) and any other GetS or GetM
  int              pregrant_upgrade_pct = 0;
  int              pregrant_pct   = 0;
  // Lines whose next taken GetS or GetM gets such a write whatever the shares
  bit              pregrant_line[logic [37:0]];
  int              flood_pct      = 0;
  bit              answer_pairs;
  bit              strict_hint;

  // Fills of these lines answer with an error this many times, on any
  // request or on upgrades only (a GetM while this L1 is listed in S)
  int              error_count[logic [37:0]];
  int              upgrade_error_count[logic [37:0]];

  // Requests answered with an error, by line, in the order taken
  wd_l2_req_op_e   error_ops[logic [37:0]][$];

  // Directory: what this L1 holds, as the L2 sees it
  wd_mesi_e        holds[logic [37:0]];
  bit              grant_open[logic [37:0]];
  bit              evict_open[logic [37:0]];
  logic [37:0]     grant_line[int];

  wd_tb_l2_rsp_t   responses[$];
  int              beat;
  wd_tb_l2_snoop_t snoop_wait[$];
  wd_tb_l2_snoop_t snoop_open[$];
  bit              snoop_presented;
  int              snoop_refused;

  // Upgrade race: line of a GetM with the S hint held at the channel head
  bit              race_open;
  logic [37:0]     race_line;
  bit              race_drawn;

  // Snoop-response message being received
  bit              srsp_busy;
  wd_l2_srsp_t     srsp_first;
  longint          notice_offered = -1;

  // Channel state of the previous cycle, for the protocol checker
  wd_l2_req_t      last_req;
  wd_l2_srsp_t     last_srsp;
  wd_l2_ack_t      last_ack;
  bit              last_req_ready;
  bit              last_srsp_ready;
  bit              last_ack_ready;
  bit              id_busy[int];

  // Second agent: doublewords this core never stores and loads only into
  // registers that are dead, so that new data never changes the trace
  bit              shared_word[logic [43:0]];
  logic [37:0]     shared_lines[$];
  bit              shared_line[logic [37:0]];

  // Values each byte may hold in this L1, from committed stores
  logic [7:0]      byte_values[logic [43:0]][$];
  int              byte_floor[logic [43:0]];
  bit              byte_unknown[logic [43:0]];

  // Statistics
  int              errors_sent;
  int              nc_requests;
  int              bursts;
  int              worst_snoop;
  int              snoops_answered;
  int              grants;
  int              evictions;
  int              line_evictions[logic [37:0]];
  int              requests;
  int              agent_writes;
  int              agent_lines_taken;
  int              downgrades_m;
  int              lines_checked;
  int              dirty_downgrade_notices;
  int              hinted;
  int              hinted_lost;
  int              races;
  int              pregrant_snoops;
  int              pregrant_upgrades;
  int              flood_snoops;
  longint          request_offered;
  longint          inval_answered[logic [37:0]];
  bit              dirty_downgraded[logic [37:0]];

  // Snoop wait from the offer, index 0 for other snoops and 1 for snoops
  // of a held line or queued behind one
  localparam int   SNOOP_BOUND  = 8;
  localparam int   LRSC_HOLD    = 64;
  // A hold ends in the cycle after its end event, and the load-hold match
  // of an offered snoop is taken from a register, so a window stays open
  // for two cycles after its end event
  localparam int   HOLD_SLACK   = 2;
  bit              offer_judge;
  int              offer_worst[2];
  int              offer_count[2];
  int              offer_late;
  int              offer_late_queued;
  int              offer_late_grant;
  string           offer_worst_text[2];
  bit              offer_keep;
  wd_tb_l2_snoop_t offer_kept[$];
  int              offer_kept_wait[$];
  wd_tb_l2_window_t windows[$];
  logic [63:0]     store_vaddr[int];
  bit              fill_wait[int];

  // Lines listed in S whose upgrade the L2 failed. The S copy may have left
  // silently while it was being upgraded, so a GetS of such a line is legal.
  bit              upgrade_failed[logic [37:0]];

  function new(virtual wd_tb_if vif, wd_tb_log log);
    this.vif = vif;
    this.log = log;
    memory = new();
  endfunction

  function void reset();
    holds.delete();
    grant_open.delete();
    evict_open.delete();
    grant_line.delete();
    responses.delete();
    snoop_wait.delete();
    snoop_open.delete();
    beat = 0;
    snoop_presented = 0;
    snoop_refused = 0;
    race_open = 0;
    race_drawn = 0;
    srsp_busy = 0;
    notice_offered = -1;
    id_busy.delete();
    byte_values.delete();
    byte_floor.delete();
    byte_unknown.delete();
    upgrade_failed.delete();
    windows.delete();
    store_vaddr.delete();
    fill_wait.delete();
    nc_requests = 0;
    last_req = '0;
    last_srsp = '0;
    last_ack = '0;
  endfunction

  function wd_mesi_e state_of(logic [37:0] line);
    return holds.exists(line) ? holds[line] : MESI_I;
  endfunction

  function bit idle();
    return responses.size() == 0 && snoop_wait.size() == 0 && snoop_open.size() == 0 &&
           !srsp_busy && grant_open.size() == 0 && evict_open.size() == 0;
  endfunction

  function void push_response(wd_tb_l2_rsp_t rsp);
    int position = responses.size();
    while (position > 0 && responses[position-1].ready_at > rsp.ready_at) position--;
    responses.insert(position, rsp);
  endfunction

  // --------------------------------------------------------------------------
  // Drive
  // --------------------------------------------------------------------------

  function void drive(longint cycle);
    wd_l2_rsp_t rsp = '0;
    wd_l2_snp_t snp = '0;

    if (race_hint_pct > 0) race_upgrade();
    vif.l2_lsu_req_ready  = $urandom_range(99) < req_ready_pct;
    if (race_open) vif.l2_lsu_req_ready = 0;
    vif.l2_lsu_srsp_ready = $urandom_range(99) < srsp_ready_pct;
    if (answer_pairs) pair_answers(cycle);
    vif.l2_lsu_ack_ready  = $urandom_range(99) < ack_ready_pct;

    // A grant waits while a snoop of its line is in flight. A grant held
    // behind a snoop ordered ahead of it can leave another such grant at
    // the head, which is then checked in turn.
    for (int pass = 0; pass < responses.size(); pass++) begin
      logic [37:0] line = responses[0].line[43:6];
      if (beat != 0 || responses[0].ready_at > cycle ||
          !(responses[0].op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M}))
        break;
      if (!(pass == 0 && snoop_busy(line) || responses[0].behind_snoop && snoop_pending(line))) break;
      begin
        wd_tb_l2_rsp_t held = responses.pop_front();
        held.ready_at = cycle + 2;
        push_response(held);
      end
    end
    if (responses.size() > 0 && responses[0].ready_at <= cycle) begin
      wd_tb_l2_rsp_t head = responses[0];
      rsp.valid = 1;
      rsp.op    = head.op;
      rsp.id    = head.id;
      rsp.error = head.error;
      rsp.beat  = beat[0];
      rsp.last  = beat == head.beats - 1;
      // Grant data is read when the grant is first offered, after every
      // snoop answer and second-agent write ordered ahead of it
      if (head.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M} && !head.data_read) begin
        if (core != null && core.verbose)
          log.info("l2", $sformatf("%s line %h id %0d offered%s", head.op.name(), head.line[43:6], head.id,
                                   head.error ? " with error" : ""));
        responses[0].data = memory.read_line({20'h0, head.line[43:6], 6'h00});
        responses[0].data_read = 1;
        head = responses[0];
      end
      if (head.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M})
        rsp.data = head.data[256*beat+:256];
      else if (head.op == RSP_NC_DATA) rsp.data = 256'(head.nc_data);
    end
    vif.l2_lsu_rsp = rsp;

    if (snoop_wait.size() == 0 && $urandom_range(99) < flood_pct) flood_snoop();
    if (snoop_wait.size() == 0) new_snoop(cycle);
    if (snoop_wait.size() > 0 && !snoop_presented && !snoop_wait[0].pre_grant &&
        (grant_open.exists(snoop_wait[0].line) || pending_grant(snoop_wait[0].line))) begin
    end else if (snoop_wait.size() > 0) begin
      snoop_presented = 1;
      snp.valid = 1;
      snp.op    = snoop_wait[0].op;
      snp.line  = snoop_wait[0].line;
    end
    vif.l2_lsu_snp = snp;

    // The channel carries one offer a cycle, so a queued snoop counts from
    // the cycle after the one ahead of it
    if (snp.valid)
      foreach (snoop_wait[i])
        if (snoop_wait[i].offer_start < 0)
          snoop_wait[i].offer_start = i == 0 || snoop_wait[i-1].offer_start < cycle ? cycle :
                                      snoop_wait[i-1].offer_start + 1;
  endfunction

  // The second agent writes a line whose upgrade is offered. The L2 orders
  // the invalidation ahead of the GetM and holds the request channel until
  // the answer is in, so the GetM is taken with the hint and no L1 copy.
  function void race_upgrade();
    wd_l2_req_t  req = vif.lsu_l2_req;
    logic [37:0] line = req.addr[43:6];
    if (race_open) begin
      if (!snoop_pending(race_line)) race_open = 0;
      return;
    end
    if (race_drawn || !req.valid || req.op != L2_GETM || !req.shared_hint) return;
    if (state_of(line) != MESI_S || !snoopable(line)) return;

    // Drawn once for each request
    race_drawn = 1;
    if ($urandom_range(99) >= race_hint_pct) return;
    if (core != null && core.verbose)
      log.info("l2", $sformatf("upgrade of line %h held behind an invalidation", line));
    inject_snoop(line, SNP_INV, 1);
    race_open = 1;
    race_line = line;
    races++;
  endfunction

  // The second agent's write of a line whose request the L2 has taken is
  // ordered ahead of the grant: the invalidation goes first and the grant
  // waits for its answer. The L1 holds the line at most in S then (rule 1 of
  // the Coherence Protocol document holds a request behind its eviction), so
  // an upgrade loses its S copy and any other request finds nothing.
  function void pregrant_snoop(logic [37:0] line, wd_mesi_e prior);
    inject_snoop(line, SNP_INV, 1);
    snoop_wait[$].pre_grant = 1;
    snoop_wait[$].prior = prior;
    pregrant_snoops++;
    if (prior == MESI_S) pregrant_upgrades++;
    if (core != null && core.verbose)
      log.info("l2", $sformatf("line %h taken by the second agent before its grant (L1 held %s)", line,
                               prior.name()));
  endfunction

  function bit snoop_pending(logic [37:0] line);
    foreach (snoop_open[i]) if (snoop_open[i].line == line) return 1;
    foreach (snoop_wait[i]) if (snoop_wait[i].line == line) return 1;
    return 0;
  endfunction

  function bit snoop_busy(logic [37:0] line);
    foreach (snoop_open[i]) if (snoop_open[i].line == line) return 1;
    return snoop_wait.size() > 0 && snoop_wait[0].line == line && snoop_presented;
  endfunction

  // Directed snoop from a test. An invalidation of a line with shared
  // doublewords is usually the second agent taking the line to write it.
  function void inject_snoop(logic [37:0] line, wd_l2_snp_op_e op, int write = -1);
    wd_tb_l2_snoop_t snoop;
    snoop.line = line;
    snoop.op = op;
    snoop.stalls = 0;
    snoop.accepted = -1;
    snoop.offered = -1;
    snoop.pre_grant = 0;
    snoop.prior = MESI_I;
    snoop.offer_start = -1;
    snoop.offer_skipped = 0;
    snoop.held = 0;
    snoop.held_reason = "";
    snoop.refused = 0;
    snoop.refused_grant = 0;
    snoop.refused_evict = 0;
    snoop.refused_open = 0;
    snoop.refused_hold = 0;
    snoop.write = op == SNP_INV && shared_line.exists(line) &&
                  (write < 0 ? $urandom_range(99) < write_pct : write > 0);
    snoop_wait.push_back(snoop);
  endfunction

  function bit snoopable(logic [37:0] line);
    if (grant_open.exists(line) || pending_grant(line)) return 0;
    foreach (snoop_open[i]) if (snoop_open[i].line == line) return 0;
    foreach (snoop_wait[i]) if (snoop_wait[i].line == line) return 0;
    return 1;
  endfunction

  // Back-to-back invalidations of up to five lines held in M
  function void snoop_burst();
    logic [37:0] candidates[$];
    foreach (holds[line]) if (holds[line] == MESI_M && snoopable(line)) candidates.push_back(line);
    candidates.shuffle();
    if (candidates.size() == 0) return;
    bursts++;
    for (int i = 0; i < 5 && i < candidates.size(); i++) inject_snoop(candidates[i], SNP_INV);
  endfunction

  // A first answer beat is taken only once the other open snoop has been
  // accepted long enough to have its answer ready too, so that an answer is
  // ready at every message boundary of an L1 that keeps accepting snoops.
  // With one snoop open, the answer is taken only after the L1 has refused
  // the offered snoop for PAIR_REFUSED cycles in a row, so that an L1 that
  // stops accepting does not stall.
  localparam int PAIR_WAIT    = 6;
  localparam int PAIR_REFUSED = 16;

  function void pair_answers(longint cycle);
    wd_l2_srsp_t offered = vif.lsu_l2_srsp;
    int          other = -1;
    if (!offered.valid || offered.beat || !(offered.op inside {SRSP_ACK, SRSP_ACK_DATA})) return;
    foreach (snoop_open[i]) if (snoop_open[i].line != offered.line) other = i;
    if (snoop_open.size() >= 2 && other >= 0)
      vif.l2_lsu_srsp_ready = cycle - snoop_open[other].accepted >= PAIR_WAIT;
    else
      vif.l2_lsu_srsp_ready = snoop_wait.size() == 0 || snoop_refused >= PAIR_REFUSED;
  endfunction

  // Snoops of lines this L1 does not hold, offered back to back so that both
  // snoop slots stay busy. Each is answered with a plain ack.
  function void flood_snoop();
    logic [37:0] line = {6'h3f, 32'($urandom())};
    if (holds.exists(line) || !snoopable(line)) return;
    inject_snoop(line, $urandom_range(1) ? SNP_INV : SNP_DOWN, 0);
    flood_snoops++;
  endfunction

  // Second agent: reads downgrade, writes invalidate
  function void new_snoop(longint cycle);
    wd_tb_l2_snoop_t snoop;
    logic [37:0]     candidates[$];
    if (burst_pct > 0 && $urandom_range(999) < burst_pct) begin
      snoop_burst();
      return;
    end
    if ($urandom_range(99) >= snoop_pct) return;
    if (shared_lines.size() > 0 && $urandom_range(99) < write_pct) begin
      agent_write_line(cycle);
      return;
    end
    // A read of the second agent downgrades, often a line held in M
    if ($urandom_range(99) < down_m_pct) begin
      foreach (holds[line]) if (holds[line] == MESI_M && snoopable(line)) candidates.push_back(line);
      if (candidates.size() > 0) begin
        inject_snoop(candidates[$urandom_range(candidates.size() - 1)], SNP_DOWN);
        downgrades_m++;
        return;
      end
    end
    foreach (holds[line])
      if (holds[line] != MESI_I && !grant_open.exists(line) && !pending_grant(line))
        candidates.push_back(line);
    if (candidates.size() > 0 && $urandom_range(99) >= snoop_free_pct) begin
      snoop.line = candidates[$urandom_range(candidates.size() - 1)];
    end else begin
      snoop.line = {6'h3f, 32'($urandom())};
      if (holds.exists(snoop.line) || grant_open.exists(snoop.line) || pending_grant(snoop.line))
        return;
    end
    foreach (snoop_open[i]) if (snoop_open[i].line == snoop.line) return;
    inject_snoop(snoop.line, $urandom_range(1) ? SNP_INV : SNP_DOWN);
  endfunction

  // --------------------------------------------------------------------------
  // Second agent
  // --------------------------------------------------------------------------

  // Takes a shared line in M: through an invalidation when this L1 holds
  // it, at once otherwise
  function void agent_write_line(longint cycle);
    logic [37:0] held[$];
    logic [37:0] line;
    foreach (shared_lines[i]) if (state_of(shared_lines[i]) != MESI_I) held.push_back(shared_lines[i]);
    if (held.size() > 0 && $urandom_range(99) < 75) line = held[$urandom_range(held.size() - 1)];
    else line = shared_lines[$urandom_range(shared_lines.size() - 1)];
    if (!snoopable(line)) return;
    if (state_of(line) != MESI_I) inject_snoop(line, SNP_INV, 1);
    else agent_store(line, cycle, -1);
  endfunction

  // New random data in some shared doublewords of the line
  function void agent_store(logic [37:0] line, longint performed, longint offered);
    int first = $urandom_range(7);
    if (core != null && core.verbose)
      log.info("l2", $sformatf("second agent writes line %h (answer offered %0d)", line, offered));
    for (int i = 0; i < 8; i++) begin
      logic [43:0] address = {line, 6'(8 * ((first + i) % 8))};
      if (!shared_word.exists(address) || i > 0 && $urandom_range(1) == 0) continue;
      memory.agent_write(64'(address), {32'($urandom()), 32'($urandom())}, performed, offered);
      agent_writes++;
    end
    if (offered >= 0) agent_lines_taken++;
  endfunction

  // Physical bytes of an access, or none outside cacheable memory
  static function bit physical(logic [63:0] vaddr, output logic [43:0] paddr);
    logic [63:0] full;
    paddr = '0;
    if (!wd_tb_ptw::translate(vaddr, full) || !wd_tb_ptw::cacheable(full)) return 0;
    paddr = full[43:0];
    return 1;
  endfunction

  // Remap targets, fault backing pages and PTEs change behind the trace
  static function bit aliased(logic [43:0] paddr);
    logic [43:0] low = 44'(wd_tb_ptw::RAM_PA + 64'h000e_0000);
    logic [43:0] high = 44'(wd_tb_ptw::RAM_PA + 64'h0010_0000);
    return paddr >= low && paddr < high;
  endfunction

  // Doublewords the second agent may write. A load result is dead when its
  // register is written again before any read; liveness over-approximates
  // reads (every rs1 and rs2 field) and FP loads count as live.
  function void plan_agent(wd_tb_trace trace);
    bit          live[32];
    bit          dead_load[int];
    bit          private_word[logic [43:0]];
    bit          touched[logic [37:0]];
    bit          reserved[logic [37:0]];
    shared_word.delete();
    shared_lines.delete();
    shared_line.delete();
    foreach (live[r]) live[r] = 1;
    for (int i = trace.insns.size() - 1; i >= 0; i--) begin
      wd_tb_insn_t insn = trace.insns[i];
      bit          writes = insn.rd != 0 && !insn.fp &&
                            insn.klass inside {"alu", "load", "muldiv", "csr", "jump", "amo", "lr", "sc"};
      if (insn.klass == "load") dead_load[i] = insn.rd == 0 || !insn.fp && !live[insn.rd];
      if (writes) live[insn.rd] = 0;
      if (insn.rs1 != 0) live[insn.rs1] = 1;
      if (insn.rs2 != 0) live[insn.rs2] = 1;
    end
    foreach (trace.insns[i]) begin
      wd_tb_insn_t insn = trace.insns[i];
      bit          is_memory = insn.klass inside {"load", "store", "amo", "lr", "sc"};
      if (!is_memory || insn.exc_cause >= 0) continue;
      if (insn.address >= wd_tb_ptw::REMAP_VA &&
          insn.address < wd_tb_ptw::REMAP_VA + 64'(wd_tb_ptw::REMAP_PAGES * 4096)) continue;
      for (int b = 0; b < (1 << insn.size); b++) begin
        logic [43:0] paddr;
        if (!physical(insn.address + 64'(b), paddr)) continue;
        touched[paddr[43:6]] = 1;
        // A snoop of a reserved line fails the SC, which the trace does not expect
        if (insn.klass inside {"lr", "sc"}) reserved[paddr[43:6]] = 1;
        if (insn.klass != "load" || !dead_load[i] || aliased(paddr))
          private_word[{paddr[43:3], 3'b000}] = 1;
      end
    end
    foreach (touched[line]) begin
      bit any = 0;
      if (aliased({line, 6'h00}) || reserved.exists(line)) continue;
      for (int w = 0; w < 8; w++) begin
        logic [43:0] address = {line, 6'(8 * w)};
        if (private_word.exists(address)) continue;
        shared_word[address] = 1;
        any = 1;
      end
      if (any) begin
        shared_lines.push_back(line);
        shared_line[line] = 1;
      end
    end
  endfunction

  // The S hint names a copy in S. The directory may have lost that copy to
  // an invalidation answered after the GetM was first offered, and a copy
  // dropped silently as a victim under upgrade leaves the directory in S.
  function void check_hint(wd_l2_req_t req, logic [37:0] line, wd_mesi_e state);
    if (req.op != L2_GETM) return;
    if (req.shared_hint) begin
      hinted++;
      if (state == MESI_I) begin
        if (inval_answered.exists(line) && inval_answered[line] >= request_offered) hinted_lost++;
        else
          log.error("l2", $sformatf("GetM for line %h with the S hint, directory has no copy and no invalidation crossed it",
                                    line));
      end
    end else if (state == MESI_S && strict_hint)
      log.error("l2", $sformatf("GetM for line %h without the S hint, directory lists this L1 in S", line));
  endfunction

  // --------------------------------------------------------------------------
  // Dirty data
  // --------------------------------------------------------------------------

  function void store_committed(wd_tb_insn_t insn, wd_op_e op);
    if (op == OP_LR) return;
    for (int b = 0; b < (1 << insn.size); b++) begin
      logic [43:0] paddr;
      if (!physical(insn.address + 64'(b), paddr)) continue;
      if (op != OP_STORE || aliased(paddr)) begin
        byte_unknown[paddr] = 1;
        continue;
      end
      if (!byte_values.exists(paddr)) begin
        byte_values[paddr].push_back(memory.read_byte(64'(paddr)));
        byte_floor[paddr] = 0;
      end
      byte_values[paddr].push_back(insn.memory_value[8*b+:8]);
    end
  endfunction

  // An atomic writes its line once it is granted, which can be before its
  // commit, so a snoop answered in between may already carry its write
  function void atomic_granted(wd_tb_insn_t insn, wd_op_e op);
    if (op inside {OP_AMO, OP_SC}) store_committed(insn, op);
  endfunction

  // Each byte of a line leaving this L1 holds what the L2 gave it or the
  // value of a committed store no older than the last one seen
  function void check_line_data(logic [37:0] line, logic [511:0] data, string what);
    int wrong = 0;
    string first = "";
    lines_checked++;
    for (int b = 0; b < 64; b++) begin
      logic [43:0] paddr = {line, 6'(b)};
      logic [7:0]  value = data[8*b+:8];
      bit          found = 0;
      if (aliased(paddr) || byte_unknown.exists(paddr)) continue;
      if (!byte_values.exists(paddr)) begin
        found = value == memory.read_byte(64'(paddr));
      end else begin
        for (int k = byte_floor[paddr]; k < byte_values[paddr].size() && !found; k++)
          if (byte_values[paddr][k] == value) begin
            byte_floor[paddr] = k;
            found = 1;
          end
      end
      if (!found) begin
        wrong++;
        if (first == "")
          first = $sformatf("byte %0d is %h, L2 holds %h (%s)", b, value,
                            memory.read_byte(64'(paddr)),
                            memory.agent_history(64'({paddr[43:3], 3'b000})));
      end
    end
    if (wrong > 0)
      log.error("l2", $sformatf("%s of line %h: %0d bytes hold no legal value, first %s", what, line,
                                wrong, first));
  endfunction

  function bit pending_grant(logic [37:0] line);
    foreach (responses[i])
      if (responses[i].op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M} &&
          responses[i].line[43:6] == line) return 1;
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Sample
  // --------------------------------------------------------------------------

  // A valid, once raised, is held with stable content until it is taken
  function void check_channels();
    if (last_req.valid && !last_req_ready && vif.lsu_l2_req !== last_req)
      log.error("l2", $sformatf("request %s %h id %0d withdrawn or changed before it was accepted (now valid %0d %s %h id %0d)",
                                last_req.op.name(), last_req.addr, last_req.id, vif.lsu_l2_req.valid,
                                vif.lsu_l2_req.op.name(), vif.lsu_l2_req.addr, vif.lsu_l2_req.id));
    if (last_srsp.valid && !last_srsp_ready && vif.lsu_l2_srsp !== last_srsp)
      log.error("l2", "snoop response withdrawn or changed before it was accepted");
    if (last_ack.valid && !last_ack_ready && vif.lsu_l2_ack !== last_ack)
      log.error("l2", "grant acknowledgement withdrawn or changed before it was accepted");
    if (!vif.lsu_l2_rsp_ready) log.error("l2", "lsu_l2_rsp_ready low outside reset");
    last_req = vif.lsu_l2_req;
    last_srsp = vif.lsu_l2_srsp;
    last_ack = vif.lsu_l2_ack;
    last_req_ready = vif.l2_lsu_req_ready;
    last_srsp_ready = vif.l2_lsu_srsp_ready;
    last_ack_ready = vif.l2_lsu_ack_ready;
  endfunction

  function void sample(longint cycle);
    wd_l2_req_t  req  = vif.lsu_l2_req;
    wd_l2_srsp_t srsp = vif.lsu_l2_srsp;
    wd_l2_ack_t  ack  = vif.lsu_l2_ack;

    if (req.valid && !(last_req.valid && !last_req_ready)) request_offered = cycle;
    check_channels();

    // A fill is outstanding from its first grant beat until its
    // acknowledgement is offered, which the install comes before
    if (vif.l2_lsu_rsp.valid && !vif.l2_lsu_rsp.beat && !vif.l2_lsu_rsp.error &&
        vif.l2_lsu_rsp.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M})
      fill_wait[int'(vif.l2_lsu_rsp.id)] = 1;
    if (ack.valid) fill_wait.delete(int'(ack.id));

    // Response beats
    if (vif.l2_lsu_rsp.valid) begin
      if (!vif.lsu_l2_rsp_ready) ;
      else if (beat == responses[0].beats - 1) begin
        wd_tb_l2_rsp_t head = responses.pop_front();
        beat = 0;
        if (head.op != RSP_EVICT_ACK) id_busy.delete(int'(head.id));
        if (head.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M} && !head.error) begin
          grant_open[head.line[43:6]] = 1;
          grant_line[int'(head.id)] = head.line[43:6];
        end
        if (head.op == RSP_EVICT_ACK) evict_open.delete(head.line[43:6]);
      end else beat++;
    end

    // Requests
    if (req.valid && vif.l2_lsu_req_ready) begin
      accept_request(req, cycle);
      race_drawn = 0;
    end

    // Snoops
    track_windows(cycle);
    count_offer_wait(cycle);
    foreach (snoop_open[i]) if (!vif.l2_lsu_srsp_ready) snoop_open[i].stalls++;
    if (snoop_open.size() >= 2 && vif.lsu_l2_snp_ready)
      log.error("l2", "snoop ready high with two snoops unanswered");
    snoop_refused = vif.l2_lsu_snp.valid && !vif.lsu_l2_snp_ready ? snoop_refused + 1 : 0;
    if (vif.l2_lsu_snp.valid && vif.lsu_l2_snp_ready) begin
      wd_tb_l2_snoop_t snoop = snoop_wait.pop_front();
      snoop_presented = 0;
      if (grant_open.exists(snoop.line)) log.error("l2", "testbench snooped a line between grant and ack");
      snoop.accepted = cycle;
      snoop.inval_id = snoop.op == SNP_INV && core != null ? core.inval_start(snoop.line, cycle) : -1;
      if (core != null && core.verbose)
        log.info("l2", $sformatf("snoop %s line %h accepted%s", snoop.op.name(), snoop.line,
                                 snoop.write ? " for a write" : ""));
      snoop_open.push_back(snoop);
    end

    if (srsp.valid && srsp.op inside {SRSP_ACK, SRSP_ACK_DATA})
      foreach (snoop_open[i])
        if (snoop_open[i].line == srsp.line && snoop_open[i].offered < 0) begin
          snoop_open[i].offered = cycle;
          if (core != null && snoop_open[i].inval_id >= 0)
            core.inval_answer_offered(snoop_open[i].inval_id, cycle);
          break;
        end
    if (srsp.valid && srsp.op inside {SRSP_PUTM, SRSP_EVICT} && notice_offered < 0)
      notice_offered = cycle;
    if (srsp.valid && vif.l2_lsu_srsp_ready) accept_srsp(srsp, cycle);

    // Grant acknowledgements
    if (ack.valid && vif.l2_lsu_ack_ready) begin
      if (!grant_line.exists(int'(ack.id))) log.error("l2", $sformatf("grant ack for id %0d with no grant", ack.id));
      else begin
        grant_open.delete(grant_line[int'(ack.id)]);
        grant_line.delete(int'(ack.id));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Snoop wait from the offer
  // --------------------------------------------------------------------------

  // A waiting cycle is not counted when the L2 offers nothing, when two
  // accepted snoops are open or when the L2 holds the answer channel. A
  // refusal with fewer than two snoops open, while a hold of the offered
  // line is possible, makes that snoop and every snoop queued behind it
  // held.
  function void count_offer_wait(longint cycle);
    bit accepted = vif.l2_lsu_snp.valid && vif.lsu_l2_snp_ready;
    bit refused  = vif.l2_lsu_snp.valid && !vif.lsu_l2_snp_ready && snoop_open.size() < 2;
    bit skip     = !vif.l2_lsu_snp.valid || snoop_open.size() >= 2 || !vif.l2_lsu_srsp_ready;
    bit held     = 0;
    if (snoop_wait.size() == 0) return;

    if (refused) begin
      held = hold_possible(snoop_wait[0].line, cycle);
      snoop_wait[0].refused++;
      if (fill_wait.size() > 0) snoop_wait[0].refused_grant++;
      if (eviction_offered()) snoop_wait[0].refused_evict++;
      if (snoop_open.size() == 1) snoop_wait[0].refused_open++;
      if (held) snoop_wait[0].refused_hold++;
      if (held && !snoop_wait[0].held) begin
        snoop_wait[0].held = 1;
        snoop_wait[0].held_reason = $sformatf("its line possibly held in cycle %0d", cycle);
      end
    end

    foreach (snoop_wait[i]) begin
      if (snoop_wait[i].offer_start < 0 || snoop_wait[i].offer_start > cycle) continue;
      if (i == 0 && accepted) continue;
      if (skip) snoop_wait[i].offer_skipped++;
      if (held && i > 0 && !snoop_wait[i].held) begin
        snoop_wait[i].held = 1;
        snoop_wait[i].held_reason = $sformatf("queued behind the refused snoop of line %h in cycle %0d",
                                              snoop_wait[0].line, cycle);
      end
    end
  endfunction

  function bit eviction_offered();
    return vif.lsu_l2_srsp.valid && vif.lsu_l2_srsp.op inside {SRSP_PUTM, SRSP_EVICT};
  endfunction

  function void record_offer(wd_tb_l2_snoop_t snoop, int wait_cycles, longint cycle);
    int    group = snoop.held ? 1 : 0;
    string text;
    text = $sformatf("%s of line %h offered in cycle %0d, accepted in %0d, answered in %0d, %0d cycles counted and %0d not; refused %0d cycles with fewer than two snoops open, %0d with a grant not yet acknowledged, %0d with an eviction offered, %0d with one snoop open, %0d with a hold of its line possible",
                     snoop.op.name(), snoop.line, snoop.offer_start, snoop.accepted, cycle,
                     wait_cycles, int'(cycle - snoop.offer_start) - wait_cycles, snoop.refused,
                     snoop.refused_grant, snoop.refused_evict, snoop.refused_open,
                     snoop.refused_hold);
    if (snoop.held) text = {text, "; held: ", snoop.held_reason};
    if (offer_keep) begin
      offer_kept.push_back(snoop);
      offer_kept_wait.push_back(wait_cycles);
    end
    offer_count[group]++;
    if (offer_count[group] == 1 || wait_cycles > offer_worst[group]) begin
      offer_worst[group] = wait_cycles;
      offer_worst_text[group] = text;
    end
    if (snoop.held || wait_cycles <= SNOOP_BOUND) return;
    offer_late++;
    if (snoop.refused == 0) offer_late_queued++;
    else if (snoop.refused_grant == snoop.refused) offer_late_grant++;
    if (offer_judge)
      log.error("snoop", $sformatf("answered %0d cycles after its offer, bound %0d: %s", wait_cycles,
                                   SNOOP_BOUND, text));
  endfunction

  function void report_offer(string name);
    string groups[2] = '{"other", "held"};
    foreach (groups[g]) begin
      $display("MEASURE %s_offer_latency_max_%s %s", name, groups[g],
               offer_count[g] > 0 ? $sformatf("%0d", offer_worst[g]) : "none");
      $display("MEASURE %s_offer_snoops_%s %0d", name, groups[g], offer_count[g]);
      if (offer_count[g] > 0) $display("measure: slowest %s snoop: %s", groups[g], offer_worst_text[g]);
    end
    $display("measure: %0d other snoops answered later than %0d cycles after the offer: %0d waited only behind refused snoops, %0d were refused only while a grant was not yet acknowledged, %0d were refused otherwise",
             offer_late, SNOOP_BOUND, offer_late_queued, offer_late_grant,
             offer_late - offer_late_queued - offer_late_grant);
  endfunction

  // --------------------------------------------------------------------------
  // Hold windows
  // --------------------------------------------------------------------------

  // A load opens a window of its lines at its issue or claim, an atomic at
  // its start grant. A load's window closes two cycles after its result or
  // squash and an atomic's two cycles after its completion. An LR keeps
  // its line open for LRSC_HOLD cycles more, for its reservation.
  function void track_windows(longint cycle);
    wd_ld_issue_t issue;
    wd_claim_t    claim;
    wd_st_issue_t store = vif.core_lsu_st_issue;
    wd_tb_uop     uop;
    bit           late;
    if (core == null) return;

    for (int p = 0; p < NUM_LD_PIPES; p++) begin
      issue = vif.core_lsu_ld_issue[p];
      if (!issue.valid || !vif.lsu_core_ld_issue_ready[p]) continue;
      uop = issued_load(int'(issue.lq_idx), cycle);
      if (uop != null) open_window(uop, issue.base + 64'(signed'(issue.imm)), WINDOW_LOAD, cycle);
    end
    for (int i = 0; i < DEC_WIDTH; i++) begin
      claim = vif.lsu_core_claim_d4[i];
      if (!claim.valid || !claim.claimed) continue;
      uop = core.find_in_group(cycle - 4, int'(claim.rob_tag), late);
      if (uop != null) open_window(uop, uop.pred_valid ? uop.pred.vaddr : uop.insn.address, WINDOW_LOAD, cycle);
    end

    if (store.valid && vif.lsu_core_st_issue_ready)
      store_vaddr[int'(store.sq_idx)] = store.base + 64'(signed'(store.imm));
    if (vif.core_lsu_start_grant) begin
      uop = core.find_live(core.grant_tag);
      if (uop != null && uop.granted && uop.dec.op inside {OP_AMO, OP_LR, OP_SC})
        open_window(uop, store_vaddr.exists(uop.sq_idx) ? store_vaddr[uop.sq_idx] : uop.insn.address,
                    uop.dec.op == OP_LR ? WINDOW_RESERVE : WINDOW_ATOMIC, cycle);
    end

    if (cycle % 16 == 0)
      for (int i = windows.size() - 1; i >= 0; i--) begin
        longint last = window_end(windows[i]);
        if (last >= 0 && last < cycle) windows.delete(i);
      end
  endfunction

  function wd_tb_uop issued_load(int lq_idx, longint cycle);
    foreach (core.rob[i])
      if (core.rob[i].has_lq && core.rob[i].lq_idx == lq_idx && core.rob[i].issued &&
          core.rob[i].issue_cycle == cycle) return core.rob[i];
    foreach (core.recent_squashed[i])
      if (core.recent_squashed[i].has_lq && core.recent_squashed[i].lq_idx == lq_idx &&
          core.recent_squashed[i].issued && core.recent_squashed[i].issue_cycle == cycle)
        return core.recent_squashed[i];
    return null;
  endfunction

  function void open_window(wd_tb_uop uop, logic [63:0] vaddr, wd_tb_window_e kind, longint cycle);
    logic [43:0]      first;
    logic [43:0]      last;
    wd_tb_l2_window_t window;
    if (!physical(vaddr, first)) return;
    window.uop = uop;
    window.line = first[43:6];
    window.start = cycle;
    window.kind = kind;
    windows.push_back(window);
    if (physical(vaddr + 64'((1 << int'(uop.dec.size)) - 1), last) && last[43:6] != first[43:6]) begin
      window.line = last[43:6];
      windows.push_back(window);
    end
  endfunction

  // Last cycle of a window, -1 while it is open
  function longint window_end(wd_tb_l2_window_t window);
    wd_tb_uop uop = window.uop;
    longint   last = -1;
    if (window.kind == WINDOW_LOAD && uop.result_seen) last = uop.result_cycle;
    else if (window.kind != WINDOW_LOAD && uop.done) last = uop.done_cycle;
    else if (uop.squashed) last = uop.squash_cycle;
    if (last < 0) return -1;
    return last + HOLD_SLACK + (window.kind == WINDOW_RESERVE ? LRSC_HOLD : 0);
  endfunction

  function bit hold_possible(logic [37:0] line, longint cycle);
    foreach (windows[i]) begin
      longint last;
      if (windows[i].line != line || windows[i].start > cycle) continue;
      last = window_end(windows[i]);
      if (last < 0 || cycle <= last) return 1;
    end
    return 0;
  endfunction

  function void accept_request(wd_l2_req_t req, longint cycle);
    wd_tb_l2_rsp_t rsp;
    logic [37:0]   line = req.addr[43:6];
    wd_mesi_e      state = state_of(line);
    requests++;
    if (core != null && core.verbose)
      log.info("l2", $sformatf("%s %h id %0d (L1 holds %s)", req.op.name(), req.addr, req.id,
                               state.name()));
    if (req.op inside {L2_GETS, L2_GETM, L2_NC_RD, L2_NC_WR}) begin
      if (id_busy.exists(int'(req.id)))
        log.error("l2", $sformatf("request id %0d reused before its response", req.id));
      id_busy[int'(req.id)] = 1;
    end
    if (req.op inside {L2_GETS, L2_GETM} && req.addr[PA_IO_BIT])
      log.error("l2", $sformatf("cacheable request for device address %h", req.addr));
    if (req.op inside {L2_NC_RD, L2_NC_WR}) begin
      if (!req.addr[PA_IO_BIT])
        log.error("l2", $sformatf("non-cacheable request for memory address %h", req.addr));
      if ((req.addr & 44'((1 << req.size) - 1)) != 0)
        log.error("l2", $sformatf("non-cacheable access at %h of size %0d not aligned", req.addr,
                                  1 << req.size));
      nc_requests++;
      if (core != null && nc_requests > core.nc_grants)
        log.error("l2", "non-cacheable request before the core granted its start");
    end
    rsp.id       = req.id;
    rsp.line     = {line, 6'h00};
    rsp.error    = 0;
    rsp.ready_at = cycle + longint'($urandom_range(max_latency, min_latency));
    rsp.beats    = 1;
    rsp.nc_data  = '0;
    rsp.data     = '0;
    rsp.data_read = 0;
    rsp.behind_snoop = 0;
    case (req.op)
      L2_GETS, L2_GETM: begin
        if (evict_open.exists(line))
          log.error("l2", $sformatf("request for line %h with its eviction unacknowledged", line));
        if (grant_open.exists(line) || pending_grant(line))
          log.error("l2", $sformatf("request for line %h with a grant outstanding", line));
        if (req.op == L2_GETS && state != MESI_I && !(state == MESI_S && upgrade_failed.exists(line)))
          log.error("l2", $sformatf("GetS for line %h already held in %s (no eviction or snoop answer seen)",
                                    line, state.name()));
        if (req.op == L2_GETM && state inside {MESI_E, MESI_M})
          log.error("l2", $sformatf("GetM for line %h already held in %s", line, state.name()));
        if (req.op == L2_GETS && req.shared_hint)
          log.error("l2", $sformatf("GetS for line %h with the S hint", line));
        check_hint(req, line, state);
        if (req.op == L2_GETS) begin
          rsp.op = $urandom_range(99) < grant_e_pct ? RSP_GRANT_E : RSP_GRANT_S;
        end else begin
          rsp.op = RSP_GRANT_M;
          rsp.ready_at += longint'(getm_extra);
        end
        // An error grant installs nothing and is not acknowledged
        if (error_count.exists(line) && error_count[line] > 0 ||
            req.op == L2_GETM && state == MESI_S && upgrade_error_count.exists(line) &&
            upgrade_error_count[line] > 0) begin
          if (error_count.exists(line) && error_count[line] > 0) error_count[line]--;
          else upgrade_error_count[line]--;
          rsp.error = 1;
          errors_sent++;
          error_ops[line].push_back(req.op);
          if (req.op == L2_GETS) holds.delete(line);
          else if (state == MESI_S) upgrade_failed[line] = 1;
        end else begin
          upgrade_failed.delete(line);
          if (req.op == L2_GETS) holds[line] = rsp.op == RSP_GRANT_E ? MESI_E : MESI_S;
          else holds[line] = MESI_M;
        end
        rsp.beats = 2;
        rsp.behind_snoop = 0;
        if ((pregrant_line.exists(line) ||
             (state == MESI_S ? pregrant_upgrade_pct : pregrant_pct) > 0 &&
             $urandom_range(99) < (state == MESI_S ? pregrant_upgrade_pct : pregrant_pct)) &&
            !snoop_pending(line)) begin
          pregrant_snoop(line, state);
          rsp.behind_snoop = 1;
        end
        pregrant_line.delete(line);
        grants++;
      end
      L2_NC_RD: begin
        rsp.op = RSP_NC_DATA;
        if (error_count.exists(line) && error_count[line] > 0) begin
          error_count[line]--;
          rsp.error = 1;
          errors_sent++;
        end
        // Right-aligned in bits 63:0
        rsp.nc_data = memory.read(64'(req.addr), int'(req.size));
      end
      default: begin
        rsp.op = RSP_NC_ACK;
        memory.write(64'(req.addr), int'(req.size), req.wdata);
      end
    endcase
    push_response(rsp);
  endfunction

  function void accept_srsp(wd_l2_srsp_t srsp, longint cycle);
    int two_beats = srsp.op inside {SRSP_ACK_DATA, SRSP_PUTM};
    if (two_beats && !srsp_busy) begin
      if (srsp.beat != 0 || srsp.last) log.error("l2", "first beat of a two-beat message malformed");
      srsp_busy  = 1;
      srsp_first = srsp;
      return;
    end
    if (srsp_busy) begin
      if (srsp.op != srsp_first.op || srsp.line != srsp_first.line || srsp.beat != 1 || !srsp.last)
        log.error("l2", "second beat does not continue the message");
      srsp_busy = 0;
    end else if (!srsp.last) log.error("l2", "one-beat message without last");
    finish_srsp(srsp, {srsp.data, srsp_first.data}, cycle);
  endfunction

  function void finish_srsp(wd_l2_srsp_t srsp, logic [511:0] data, longint cycle);
    logic [37:0]   line  = srsp.line;
    wd_mesi_e      state = state_of(line);
    wd_tb_l2_rsp_t rsp;
    int            found = -1;
    if (core != null && core.verbose)
      log.info("l2", $sformatf("%s line %h id %0d (L1 holds %s)", srsp.op.name(), line, srsp.id,
                               state.name()));
    case (srsp.op)
      SRSP_ACK, SRSP_ACK_DATA: begin
        foreach (snoop_open[i]) if (found < 0 && snoop_open[i].line == line) found = i;
        if (found < 0) begin
          log.error("l2", $sformatf("snoop answer for line %h with no snoop", line));
          return;
        end
        begin
          wd_tb_l2_snoop_t snoop = snoop_open[found];
          int latency = int'(cycle - snoop.accepted) - snoop.stalls;
          snoop_open.delete(found);
          snoops_answered++;
          if (latency > worst_snoop) worst_snoop = latency;
          if (latency > SNOOP_BOUND)
            log.error("l2", $sformatf("snoop of line %h answered after %0d cycles", line, latency));
          record_offer(snoop, int'(cycle - snoop.offer_start) - snoop.offer_skipped - snoop.stalls, cycle);
          if (srsp.op == SRSP_ACK_DATA)
            check_line_data(line, data, snoop.op == SNP_INV ? "invalidation answer" : "downgrade answer");
          if (snoop.pre_grant) begin
            if (srsp.op == SRSP_ACK_DATA)
              log.error("l2", $sformatf("invalidation of line %h before its grant answered with data, L1 held %s",
                                        line, snoop.prior.name()));
            if (snoop.prior == MESI_S && core != null) core.line_lost(line, snoop.accepted, snoop.offered);
            inval_answered[line] = cycle;
            if (snoop.write) agent_store(line, cycle, snoop.offered);
            return;
          end
          // A request that reached the L2 after the snoop is ordered after it
          if (grant_open.exists(line) || pending_grant(line)) begin
            if (srsp.op == SRSP_ACK_DATA) memory.write_line({20'h0, line, 6'h00}, data);
            if (snoop.write) agent_store(line, cycle, snoop.offered);
            return;
          end
          if (srsp.op == SRSP_ACK_DATA) begin
            if (state inside {MESI_E, MESI_M}) memory.write_line({20'h0, line, 6'h00}, data);
            else if (state == MESI_S) log.error("l2", $sformatf("snoop data for line %h held in S", line));
          end else if (state == MESI_M)
            log.error("l2", $sformatf("snoop of line %h held in M answered without data", line));
          if (snoop.op == SNP_INV && state != MESI_I && core != null)
            core.line_lost(line, snoop.accepted, snoop.offered);
          if (snoop.op == SNP_INV) begin
            holds.delete(line);
            inval_answered[line] = cycle;
          end else if (state != MESI_I) holds[line] = MESI_S;
          if (snoop.op == SNP_DOWN && srsp.op == SRSP_ACK_DATA) dirty_downgraded[line] = 1;
          else dirty_downgraded.delete(line);
          if (snoop.write) agent_store(line, cycle, snoop.offered);
        end
      end
      SRSP_PUTM, SRSP_EVICT: begin
        // A notice behind a request of its line would clear the new owner
        if (grant_open.exists(line) || pending_grant(line))
          log.error("l2", $sformatf("%s of line %h while its request is granted or waiting for the grant",
                                    srsp.op.name(), line));
        if (srsp.op == SRSP_PUTM) begin
          check_line_data(line, data, "PutM");
          if (state inside {MESI_E, MESI_M}) memory.write_line({20'h0, line, 6'h00}, data);
          else log.error("l2", $sformatf("PutM of line %h held in %s", line, state.name()));
        end else if (state == MESI_M)
          log.error("l2", $sformatf("clean eviction notice for line %h held in M", line));
        if (srsp.op == SRSP_EVICT && dirty_downgraded.exists(line)) dirty_downgrade_notices++;
        dirty_downgraded.delete(line);
        if (state != MESI_I && core != null) core.line_lost(line, cycle - 1, notice_offered);
        notice_offered = -1;
        holds.delete(line);
        evict_open[line] = 1;
        evictions++;
        line_evictions[line] = line_evictions.exists(line) ? line_evictions[line] + 1 : 1;
        rsp.op       = RSP_EVICT_ACK;
        rsp.id       = srsp.id;
        rsp.line     = {line, 6'h00};
        rsp.error    = 0;
        rsp.beats    = 1;
        rsp.data     = '0;
        rsp.nc_data  = '0;
        rsp.ready_at = cycle + longint'($urandom_range(max_latency, min_latency)) + evict_ack_min;
        rsp.data_read = 0;
        rsp.behind_snoop = 0;
        push_response(rsp);
      end
      default: ;
    endcase
  endfunction

endclass
