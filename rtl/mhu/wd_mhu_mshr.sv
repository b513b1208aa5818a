// ============================================================================
// wd_mhu_mshr.sv  MSHR table, fill buffers and fill ports
// ============================================================================

module wd_mhu_mshr
  import wd_pkg::*;
  import wd_mhu_pkg::*;
#(
    parameter bit          STACK_CACHE = 1'b1,
    parameter int unsigned ENTRIES     = MSHR_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,
    input logic live_i,

    // Miss ports
    input  wd_miss_req_t  [NUM_MISS_PORTS-1:0] cache_mshr_miss,
    output wd_miss_rsp_t  [NUM_MISS_PORTS-1:0] mshr_cache_miss_rsp,
    output wd_mshr_wake_t                      mshr_all_wake,
    output logic                               mshr_all_free,

    // First waiters: load-queue index of each load miss, loads finished or
    // gone, and accesses performed at the store ports
    input  lq_idx_t        [NUM_LD_PIPES+NUM_SC_PORTS-1:0] lq_mshr_miss_idx,
    input  logic           [               LQ_ENTRIES-1:0] lq_mshr_settled,
    input  logic                                           dc_mshr_st_from_cb,
    input  wd_line_inval_t                                 dc_mshr_st_done,
    input  wd_line_inval_t                                 sc_mshr_st_done,
    input  logic                                           sq_mshr_atomic_done,
    input  wd_resv_t                                       dc_mshr_resv,
    input  wd_l2_snp_t                                     l2_mshr_snp,
    input  logic                                           snoop_mshr_accept,
    input  wd_line_inval_t [                NUM_INVAL-1:0] mhu_mshr_line_gone,
    output logic           [             MSHR_ENTRIES-1:0] mshr_all_waiting,
    output logic           [             MSHR_ENTRIES-1:0] mshr_all_release,
    output line_addr_t     [             MSHR_ENTRIES-1:0] mshr_all_line,
    output logic           [             MSHR_ENTRIES-1:0] mshr_all_to_stack,
    output logic                                           mshr_snoop_hold,
    output line_addr_t                                     mshr_snoop_hold_line,
    output logic                                           mshr_snoop_load_hold,
    output wd_way_hold_t   [             MSHR_ENTRIES-1:0] mshr_dc_load_hold,
    output wd_way_hold_t   [             MSHR_ENTRIES-1:0] mshr_sc_load_hold,

    // Lookups of the other cache
    output mshr_lookup_t mshr_coh_lookup_dc,
    input  logic         coh_mshr_lookup_dc_taken,
    output mshr_lookup_t mshr_coh_lookup_sc,
    input  logic         coh_mshr_lookup_sc_taken,
    input  lookup_rsp_t  coh_mshr_lookup_dc_rsp,
    input  lookup_rsp_t  coh_mshr_lookup_sc_rsp,

    // Snoop probe of the line buffers
    input  snoop_probe_t snoop_mshr_probe,
    output probe_rsp_t   mshr_snoop_probe_rsp,

    // GetS and GetM
    output l2_get_t                      mshr_l2_get,
    input  logic                         l2_mshr_get_taken,
    input  logic       [ WB_ENTRIES-1:0] wb_mshr_busy,
    input  line_addr_t [ WB_ENTRIES-1:0] wb_mshr_line,
    input  logic       [SNOOP_SLOTS-1:0] snoop_mshr_open,
    input  line_addr_t [SNOOP_SLOTS-1:0] snoop_mshr_line,

    // Grants and grant acknowledgements
    input  wd_l2_rsp_t l2_mshr_grant,
    output mshr_ack_t  mshr_l2_ack,
    input  logic       l2_mshr_ack_taken,

    // Fills
    input  logic           wb_mshr_fill_dc_ok,
    input  logic           wb_mshr_fill_sc_ok,
    output logic           mshr_wb_fill_dc_start,
    output logic           mshr_wb_fill_sc_start,
    output wd_line_inval_t mshr_snoop_fill_dc,
    output wd_line_inval_t mshr_snoop_fill_sc,
    output logic           mshr_snoop_fill_dc_due,
    output logic           mshr_snoop_fill_sc_due,
    output wd_fill_req_t   mhu_dc_fill,
    input  logic           dc_mhu_fill_ready,
    input  wd_fill_done_t  dc_mhu_fill_done,
    output wd_fill_req_t   mhu_sc_fill,
    input  logic           sc_mhu_fill_ready,
    input  wd_fill_done_t  sc_mhu_fill_done,

    // Victims dropped without a notice; their data is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wd_victim_t dc_mshr_victim,
    input  wd_victim_t sc_mshr_victim,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       mshr_wb_dc_victim_silent,
    output logic       mshr_wb_sc_victim_silent
);

  localparam int unsigned Ports = NUM_MISS_PORTS;

  // A reduced build holds the entries past ENTRIES free and never picks
  // them, so MSHR indices and L2 ids keep their full-size encoding.
  if (ENTRIES < 1 || ENTRIES > MSHR_ENTRIES) begin : g_size_check
    $error("wd_mhu_mshr: ENTRIES must be from 1 to %0d", MSHR_ENTRIES);
  end

  mshr_entry_t [ MSHR_ENTRIES-1:0]                   entry_q;
  mshr_entry_t [ MSHR_ENTRIES-1:0]                   entry_d;
  line_data_t  [ MSHR_ENTRIES-1:0]                   buffer_q;

  // ==========================================================================
  // Miss ports: merge into a live MSHR or allocate one a cycle
  // ==========================================================================

  logic        [        Ports-1:0][MSHR_ENTRIES-1:0] port_match;
  logic        [        Ports-1:0]                   port_merge;
  logic        [        Ports-1:0]                   port_held;
  logic        [ MSHR_ENTRIES-1:0]                   entry_held;
  mshr_idx_t   [        Ports-1:0]                   port_match_idx;
  logic        [ MSHR_ENTRIES-1:0]                   entry_free;
  logic                                              free_found;
  mshr_idx_t                                         free_idx;
  logic                                              alloc_valid;
  logic        [$clog2(Ports)-1:0]                   alloc_port;
  logic        [        Ports-1:0]                   port_with_alloc;
  logic        [        Ports-1:0]                   alloc_pick;
  logic        [        Ports-1:0][Ports-1:0]        port_same_line;
  logic                                              refuse_retry;

  // An entry with an own lookup in flight keeps its index until the answer
  function automatic logic own_in_flight(own_read_e own_read);
    return (own_read == OWN_SENT) || (own_read == OWN_STALE);
  endfunction

  // First waiter of a miss from each port. A miss at the data-cache store
  // port without a commit-buffer answer comes from an atomic.
  function automatic waiter_e waiter_kind(int port);
    if (port == int'(DC_ST_MISS_PORT)) begin
      return dc_mshr_st_from_cb ? WAITER_STORE : WAITER_ATOMIC;
    end
    if (port == int'(SC_WR_MISS_PORT)) begin
      return WAITER_STORE;
    end
    return WAITER_LOAD;
  endfunction

  function automatic lq_idx_t waiter_index(int port);
    if (port < int'(DC_ST_MISS_PORT)) begin
      return lq_mshr_miss_idx[port];
    end
    if ((port >= int'(SC_RD_MISS_PORT)) && (port < int'(SC_WR_MISS_PORT))) begin
      return lq_mshr_miss_idx[port-int'(SC_RD_MISS_PORT)+NUM_LD_PIPES];
    end
    return '0;
  endfunction

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      entry_held[idx] = (entry_q[idx].phase == MS_HOLD);
    end
  end

  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      port_match_idx[port] = '0;
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        port_match[port][idx] = (entry_q[idx].phase != MS_FREE)
                             && (entry_q[idx].line == cache_mshr_miss[port].line);
        port_match_idx[port] |= port_match[port][idx] ? mshr_idx_t'(idx) : '0;
      end
      // A held line refuses every new miss until its first waiter is gone. A
      // line has one MSHR at most, so the match is one-hot and is encoded and
      // selected with OR trees rather than a priority chain.
      port_held[port]  = cache_mshr_miss[port].valid && |(port_match[port] & entry_held);
      port_merge[port] = cache_mshr_miss[port].valid && |port_match[port] && !port_held[port];
    end
  end

  always_comb begin
    free_found = 1'b0;
    free_idx   = '0;
    for (int idx = MSHR_ENTRIES - 1; idx >= 0; idx--) begin
      entry_free[idx] = (idx < ENTRIES) && (entry_q[idx].phase == MS_FREE);
      if (entry_free[idx]) begin
        free_found = 1'b1;
        free_idx   = mshr_idx_t'(idx);
      end
    end
  end

  always_comb begin
    alloc_valid = 1'b0;
    alloc_port  = '0;
    alloc_pick  = '0;
    for (int port = Ports - 1; port >= 0; port--) begin
      if (cache_mshr_miss[port].valid && !(|port_match[port])) begin
        alloc_valid = live_i && free_found;
        alloc_port  = ($clog2(Ports))'(port);
        alloc_pick  = '0;
        alloc_pick[port] = 1'b1;
      end
    end
  end

  // Port lines compared pairwise alongside the MSHR compare, so the merge
  // into a new allocation is an AND-OR behind the pick, not a second compare
  always_comb begin
    for (int port = 0; port < Ports; port++) begin
      for (int other = 0; other < Ports; other++) begin
        port_same_line[port][other] = (cache_mshr_miss[port].line == cache_mshr_miss[other].line);
      end
    end
  end

  // A second port that misses on the line being allocated merges into it
  always_comb begin
    refuse_retry = 1'b0;
    for (int port = 0; port < Ports; port++) begin
      port_with_alloc[port] = alloc_valid && cache_mshr_miss[port].valid
                           && !(|port_match[port])
                           && |(alloc_pick & port_same_line[port]);
      mshr_cache_miss_rsp[port].accepted = live_i && (port_merge[port] || port_with_alloc[port]);
      mshr_cache_miss_rsp[port].mshr = port_merge[port] ? port_match_idx[port] : free_idx;
      if (cache_mshr_miss[port].valid && !(|port_match[port]) && !port_with_alloc[port]
          && free_found) begin
        refuse_retry = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Arbitration of lookups, requests, fills, wakes and acks
  // ==========================================================================

  logic      fill_dc_due;
  logic      fill_sc_due;
  mshr_idx_t fill_dc_pick;
  mshr_idx_t fill_sc_pick;
  logic      dc_fill_start;
  logic      sc_fill_start;

  wd_mhu_arb #(
      .STACK_CACHE(STACK_CACHE)
  ) u_arb (
      .clk_i                  (clk_i),
      .rst_ni                 (rst_ni),
      .live_i                 (live_i),
      .mshr_arb_entry         (entry_q),
      .wb_arb_busy            (wb_mshr_busy),
      .wb_arb_line            (wb_mshr_line),
      .snoop_arb_open         (snoop_mshr_open),
      .snoop_arb_line         (snoop_mshr_line),
      .arb_coh_lookup_dc      (mshr_coh_lookup_dc),
      .coh_arb_lookup_dc_taken(coh_mshr_lookup_dc_taken),
      .arb_coh_lookup_sc      (mshr_coh_lookup_sc),
      .coh_arb_lookup_sc_taken(coh_mshr_lookup_sc_taken),
      .arb_l2_get             (mshr_l2_get),
      .l2_arb_get_taken       (l2_mshr_get_taken),
      .arb_all_wake           (mshr_all_wake),
      .arb_l2_ack             (mshr_l2_ack),
      .l2_arb_ack_taken       (l2_mshr_ack_taken),
      .mshr_arb_fill_dc_start (dc_fill_start),
      .mshr_arb_fill_sc_start (sc_fill_start),
      .arb_mshr_fill_dc_due   (fill_dc_due),
      .arb_mshr_fill_sc_due   (fill_sc_due),
      .arb_mshr_fill_dc_pick  (fill_dc_pick),
      .arb_mshr_fill_sc_pick  (fill_sc_pick)
  );

  // ==========================================================================
  // Fill ports
  // ==========================================================================

  // A data-cache fill is held until its install; a stack-cache fill is taken
  // at once and installs a few cycles later.
  logic       dc_fill_active_q;
  mshr_idx_t  dc_fill_idx_q;
  line_addr_t dc_fill_line_q;
  logic       sc_fill_active_q;
  logic       sc_fill_taken_q;
  mshr_idx_t  sc_fill_idx_q;
  line_addr_t sc_fill_line_q;

  assign dc_fill_start = live_i && !dc_fill_active_q && fill_dc_due && wb_mshr_fill_dc_ok;
  assign sc_fill_start = live_i && STACK_CACHE && !sc_fill_active_q && fill_sc_due
                      && wb_mshr_fill_sc_ok;

  assign mshr_wb_fill_dc_start = dc_fill_start;
  assign mshr_wb_fill_sc_start = sc_fill_start;
  assign mshr_snoop_fill_dc_due = live_i && fill_dc_due;
  assign mshr_snoop_fill_sc_due = live_i && STACK_CACHE && fill_sc_due;
  // The snoop acceptance compares the offered line with these copies, so
  // that no MSHR select sits on the path from the L2 input to its ready
  assign mshr_snoop_fill_dc.valid = dc_fill_active_q;
  assign mshr_snoop_fill_dc.line = dc_fill_line_q;
  assign mshr_snoop_fill_sc.valid = sc_fill_active_q;
  assign mshr_snoop_fill_sc.line = sc_fill_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_fill_active_q <= 1'b0;
      dc_fill_idx_q    <= '0;
      dc_fill_line_q   <= '0;
      sc_fill_active_q <= 1'b0;
      sc_fill_taken_q  <= 1'b0;
      sc_fill_idx_q    <= '0;
      sc_fill_line_q   <= '0;
    end else begin
      if (dc_fill_start) begin
        dc_fill_active_q <= 1'b1;
        dc_fill_idx_q    <= fill_dc_pick;
        dc_fill_line_q   <= entry_q[fill_dc_pick].line;
      end else if (dc_mhu_fill_ready) begin
        dc_fill_active_q <= 1'b0;
      end
      if (sc_fill_start) begin
        sc_fill_active_q <= 1'b1;
        sc_fill_taken_q  <= 1'b0;
        sc_fill_idx_q    <= fill_sc_pick;
        sc_fill_line_q   <= entry_q[fill_sc_pick].line;
      end else if (sc_mhu_fill_done.valid) begin
        sc_fill_active_q <= 1'b0;
        sc_fill_taken_q  <= 1'b0;
      end else if (mhu_sc_fill.valid && sc_mhu_fill_ready) begin
        sc_fill_taken_q <= 1'b1;
      end
    end
  end

  always_comb begin
    mhu_dc_fill       = '0;
    mhu_dc_fill.valid = dc_fill_active_q;
    mhu_dc_fill.line  = entry_q[dc_fill_idx_q].line;
    mhu_dc_fill.state = entry_q[dc_fill_idx_q].state;
    mhu_dc_fill.data  = buffer_q[dc_fill_idx_q];
    mhu_dc_fill.mshr  = dc_fill_idx_q;
    mhu_sc_fill       = '0;
    mhu_sc_fill.valid = sc_fill_active_q && !sc_fill_taken_q;
    mhu_sc_fill.line  = entry_q[sc_fill_idx_q].line;
    mhu_sc_fill.state = entry_q[sc_fill_idx_q].state;
    mhu_sc_fill.data  = buffer_q[sc_fill_idx_q];
    mhu_sc_fill.mshr  = sc_fill_idx_q;
  end

  // ==========================================================================
  // Snoop probe and silent victims
  // ==========================================================================

  logic      [MSHR_ENTRIES-1:0] probe_hit;
  mshr_idx_t                    probe_idx;

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      probe_hit[idx] = snoop_mshr_probe.valid && (entry_q[idx].phase == MS_FILL)
                    && (entry_q[idx].line == snoop_mshr_probe.line);
    end
  end

  assign probe_idx                  = first_set(probe_hit);
  assign mshr_snoop_probe_rsp.hit   = |probe_hit;
  assign mshr_snoop_probe_rsp.dirty = |probe_hit && (entry_q[probe_idx].state == MESI_M);
  assign mshr_snoop_probe_rsp.data  = buffer_q[probe_idx];

  // An S victim whose MSHR is upgrading it leaves without a notice, also
  // once the grant waits in the fill buffer, since the L2 lists the line in M.
  function automatic logic upgrading(logic valid, line_addr_t line, wd_mesi_e state, logic stack);
    logic found;
    found = 1'b0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      if ((entry_q[idx].line == line) && entry_q[idx].want_m
          && (entry_q[idx].to_stack == stack)
          && ((entry_q[idx].phase inside {MS_LOOKUP, MS_PROBE, MS_REQUEST, MS_WAIT, MS_BEAT})
              || ((entry_q[idx].phase inside {MS_FILL, MS_FILLING}) && entry_q[idx].from_l2))) begin
        found = 1'b1;
      end
    end
    return valid && (state == MESI_S) && found;
  endfunction

  assign mshr_wb_dc_victim_silent = upgrading(
      dc_mshr_victim.valid, dc_mshr_victim.line, dc_mshr_victim.state, 1'b0
  );
  assign mshr_wb_sc_victim_silent = upgrading(
      sc_mshr_victim.valid, sc_mshr_victim.line, sc_mshr_victim.state, 1'b1
  );

  // ==========================================================================
  // Entry update
  // ==========================================================================

  logic freed_any;

  function automatic wd_mesi_e grant_state(wd_l2_rsp_op_e op);
    wd_mesi_e state;
    case (op)
      RSP_GRANT_S: state = MESI_S;
      RSP_GRANT_E: state = MESI_E;
      default:     state = MESI_M;
    endcase
    return state;
  endfunction

  logic      grant_valid;
  mshr_idx_t grant_idx;

  assign grant_valid = l2_mshr_grant.valid
                    && (l2_mshr_grant.op inside {RSP_GRANT_S, RSP_GRANT_E, RSP_GRANT_M});
  assign grant_idx = mshr_idx_t'(l2_mshr_grant.id);

  // First waiters settled, and lines that left their cache
  logic [MSHR_ENTRIES-1:0] settled;
  logic [MSHR_ENTRIES-1:0] line_gone;
  logic [MSHR_ENTRIES-1:0] snooped;
  logic [MSHR_ENTRIES-1:0] snoop_inv;

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      wd_line_inval_t st_done;
      st_done = entry_q[idx].to_stack ? sc_mshr_st_done : dc_mshr_st_done;
      unique case (entry_q[idx].waiter)
        WAITER_LOAD:   settled[idx] = lq_mshr_settled[entry_q[idx].waiter_idx];
        WAITER_STORE:  settled[idx] = st_done.valid && (st_done.line == entry_q[idx].line);
        WAITER_ATOMIC: settled[idx] = sq_mshr_atomic_done;
        default:       settled[idx] = 1'b0;
      endcase
      snooped[idx]   = snoop_mshr_probe.valid && (snoop_mshr_probe.line == entry_q[idx].line);
      snoop_inv[idx] = snooped[idx] && (snoop_mshr_probe.op == SNP_INV);
      line_gone[idx] = 1'b0;
      for (int port = 0; port < NUM_INVAL; port++) begin
        line_gone[idx] |= mhu_mshr_line_gone[port].valid
                       && (mhu_mshr_line_gone[port].line == entry_q[idx].line);
      end
    end
  end

  function automatic mshr_entry_t installed(mshr_entry_t entry);
    mshr_entry_t next;
    next         = entry;
    next.ack_due = entry.from_l2;
    if (entry.want_m && (entry.state == MESI_S)) begin
      next.phase    = MS_REQUEST;
      next.from_l2  = 1'b0;
      next.hint     = 1'b1;
      next.own_read = OWN_NONE;
    end else begin
      next.phase    = MS_HOLD;
      next.wake_due = 1'b1;
    end
    return next;
  endfunction

  always_comb begin
    entry_d   = entry_q;
    freed_any = 1'b0;

    // A waiter that completed or was squashed is gone. A held line that left
    // its cache keeps nothing for its waiter, which will miss again, and a
    // held line taken to S by a snoop may no longer serve a store waiter.
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      if (settled[idx] || ((line_gone[idx] || snooped[idx]) && (entry_q[idx].phase == MS_HOLD)))
      begin
        entry_d[idx].waiter = WAITER_NONE;
      end
      // The hint follows the L2's view: an S copy dropped silently as an
      // upgrade victim is still listed there, an invalidated one is not.
      if (snoop_inv[idx]) begin
        if (entry_q[idx].own_read == OWN_SENT) begin
          entry_d[idx].own_read = OWN_STALE;
        end
        if (!(mshr_l2_get.valid && (mshr_l2_get.mshr == mshr_idx_t'(idx)))) begin
          entry_d[idx].hint = 1'b0;
        end
      end
    end

    // Merges raise the write intent while the request is unsent. A request
    // already on the channel keeps its opcode until the L2 takes it.
    for (int port = 0; port < Ports; port++) begin
      if (port_merge[port] && cache_mshr_miss[port].want_m
          && (entry_q[port_match_idx[port]].phase inside {MS_LOOKUP, MS_PROBE, MS_REQUEST})
          && !(mshr_l2_get.valid && (mshr_l2_get.mshr == port_match_idx[port]))) begin
        entry_d[port_match_idx[port]].want_m = 1'b1;
      end
    end

    // allocation
    if (alloc_valid) begin
      entry_d[free_idx]            = '0;
      entry_d[free_idx].phase      = STACK_CACHE ? MS_LOOKUP : MS_REQUEST;
      entry_d[free_idx].line       = cache_mshr_miss[alloc_port].line;
      entry_d[free_idx].to_stack   = STACK_CACHE && cache_mshr_miss[alloc_port].to_stack;
      entry_d[free_idx].waiter     = waiter_kind(int'(alloc_port));
      entry_d[free_idx].waiter_idx = waiter_index(int'(alloc_port));
      for (int port = 0; port < Ports; port++) begin
        if (port_with_alloc[port] && cache_mshr_miss[port].want_m) begin
          entry_d[free_idx].want_m   = 1'b1;
          entry_d[free_idx].own_read = OWN_DUE;
        end
      end
    end

    // Lookups issued and answered. An answer from the requesting cache itself
    // only sets the hint, and a line that left since then gives none.
    if (mshr_coh_lookup_dc.valid && coh_mshr_lookup_dc_taken) begin
      if (mshr_coh_lookup_dc.own) begin
        entry_d[mshr_coh_lookup_dc.mshr].own_read = OWN_SENT;
      end else begin
        entry_d[mshr_coh_lookup_dc.mshr].phase = MS_PROBE;
      end
    end
    if (mshr_coh_lookup_sc.valid && coh_mshr_lookup_sc_taken) begin
      if (mshr_coh_lookup_sc.own) begin
        entry_d[mshr_coh_lookup_sc.mshr].own_read = OWN_SENT;
      end else begin
        entry_d[mshr_coh_lookup_sc.mshr].phase = MS_PROBE;
      end
    end
    if (coh_mshr_lookup_dc_rsp.valid) begin
      if (!entry_q[coh_mshr_lookup_dc_rsp.mshr].to_stack) begin
        entry_d[coh_mshr_lookup_dc_rsp.mshr].own_read = OWN_NONE;
        entry_d[coh_mshr_lookup_dc_rsp.mshr].hint = coh_mshr_lookup_dc_rsp.hit
            && (coh_mshr_lookup_dc_rsp.state == MESI_S)
            && (entry_q[coh_mshr_lookup_dc_rsp.mshr].own_read == OWN_SENT)
            && !snoop_inv[coh_mshr_lookup_dc_rsp.mshr];
      end else begin
        entry_d[coh_mshr_lookup_dc_rsp.mshr].phase = coh_mshr_lookup_dc_rsp.hit ? MS_FILL
                                                                              : MS_REQUEST;
        entry_d[coh_mshr_lookup_dc_rsp.mshr].state = coh_mshr_lookup_dc_rsp.state;
      end
    end
    if (coh_mshr_lookup_sc_rsp.valid) begin
      if (entry_q[coh_mshr_lookup_sc_rsp.mshr].to_stack) begin
        entry_d[coh_mshr_lookup_sc_rsp.mshr].own_read = OWN_NONE;
        entry_d[coh_mshr_lookup_sc_rsp.mshr].hint = coh_mshr_lookup_sc_rsp.hit
            && (coh_mshr_lookup_sc_rsp.state == MESI_S)
            && (entry_q[coh_mshr_lookup_sc_rsp.mshr].own_read == OWN_SENT)
            && !snoop_inv[coh_mshr_lookup_sc_rsp.mshr];
      end else begin
        entry_d[coh_mshr_lookup_sc_rsp.mshr].phase = coh_mshr_lookup_sc_rsp.hit ? MS_FILL
                                                                              : MS_REQUEST;
        entry_d[coh_mshr_lookup_sc_rsp.mshr].state = coh_mshr_lookup_sc_rsp.state;
      end
    end

    // request sent
    if (mshr_l2_get.valid && l2_mshr_get_taken) begin
      entry_d[mshr_l2_get.mshr].phase = MS_WAIT;
    end

    // grant beats; an error grant installs nothing
    if (grant_valid && !l2_mshr_grant.last) begin
      entry_d[grant_idx].phase = MS_BEAT;
    end
    if (grant_valid && l2_mshr_grant.last) begin
      if (l2_mshr_grant.error) begin
        entry_d[grant_idx].phase      = MS_HOLD;
        entry_d[grant_idx].waiter     = WAITER_NONE;
        entry_d[grant_idx].wake_due   = 1'b1;
        entry_d[grant_idx].wake_error = 1'b1;
      end else begin
        entry_d[grant_idx].phase   = MS_FILL;
        entry_d[grant_idx].from_l2 = 1'b1;
        entry_d[grant_idx].state   = grant_state(l2_mshr_grant.op);
      end
    end

    // snoop on a held line: an invalidation cancels the migration, a
    // downgrade lets it finish in S
    if (mshr_snoop_probe_rsp.hit) begin
      if (snoop_mshr_probe.op == SNP_INV) begin
        entry_d[probe_idx].phase = MS_REQUEST;
        entry_d[probe_idx].state = MESI_I;
      end else if (entry_q[probe_idx].state != MESI_I) begin
        entry_d[probe_idx].state = MESI_S;
      end
    end

    // fills
    if (dc_fill_start) begin
      entry_d[fill_dc_pick].phase = MS_FILLING;
    end
    if (sc_fill_start) begin
      entry_d[fill_sc_pick].phase = MS_FILLING;
    end
    // An install in S for a write intent asks for M at once, with the hint,
    // and wakes nobody yet, since the waiting store could not complete.
    if (dc_mhu_fill_done.valid) begin
      entry_d[dc_mhu_fill_done.mshr] = installed(entry_q[dc_mhu_fill_done.mshr]);
    end
    if (sc_mhu_fill_done.valid) begin
      entry_d[sc_mhu_fill_done.mshr] = installed(entry_q[sc_mhu_fill_done.mshr]);
    end

    // wake and acknowledgement sent
    if (mshr_all_wake.valid) begin
      entry_d[mshr_all_wake.mshr].wake_due = 1'b0;
    end
    if (mshr_l2_ack.valid && l2_mshr_ack_taken) begin
      entry_d[mshr_l2_ack.mshr].ack_due = 1'b0;
    end

    // release once the first waiter is gone
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      mshr_all_release[idx] = (entry_q[idx].phase == MS_HOLD)
                           && (entry_q[idx].waiter == WAITER_NONE)
                           && !entry_q[idx].wake_due && !entry_q[idx].ack_due
                           && !own_in_flight(entry_q[idx].own_read);
      if (mshr_all_release[idx]) begin
        entry_d[idx].phase = MS_FREE;
        freed_any          = 1'b1;
      end
    end
  end

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      mshr_all_waiting[idx]  = (entry_q[idx].phase == MS_HOLD)
                            && (entry_q[idx].waiter != WAITER_NONE);
      mshr_all_line[idx] = entry_q[idx].line;
      mshr_all_to_stack[idx] = entry_q[idx].to_stack;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q       <= '0;
      mshr_all_free <= 1'b0;
    end else begin
      // Entries past a reduced size are held at their reset value by a
      // constant, so that synthesis ties them off instead of dropping them
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        entry_q[idx] <= (idx < ENTRIES) ? entry_d[idx] : '0;
      end
      mshr_all_free <= freed_any || refuse_retry;
    end
  end

  // ==========================================================================
  // Snoop holds
  // ==========================================================================

  wd_mhu_hold #(
      .ENTRIES(ENTRIES)
  ) u_hold (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .mshr_hold_entry      (entry_q),
      .mshr_hold_entry_next (entry_d),
      .cache_hold_st_miss   (cache_mshr_miss[DC_ST_MISS_PORT].valid),
      .dc_hold_st_from_cb   (dc_mshr_st_from_cb),
      .mshr_hold_st_miss_rsp(mshr_cache_miss_rsp[DC_ST_MISS_PORT]),
      .dc_hold_fill_done    (dc_mhu_fill_done),
      .sc_hold_fill_done    (sc_mhu_fill_done),
      .sq_hold_atomic_done  (sq_mshr_atomic_done),
      .dc_hold_resv         (dc_mshr_resv),
      .l2_hold_snp          (l2_mshr_snp),
      .snoop_hold_accept    (snoop_mshr_accept),
      .hold_snoop_hold      (mshr_snoop_hold),
      .hold_snoop_hold_line (mshr_snoop_hold_line),
      .hold_snoop_load_hold (mshr_snoop_load_hold),
      .hold_dc_load_hold    (mshr_dc_load_hold),
      .hold_sc_load_hold    (mshr_sc_load_hold)
  );

  // ==========================================================================
  // Line buffers
  // ==========================================================================

  // Kept as flops with per-half enables, since fills read a whole line and
  // the snoop probe reads another entry in the same cycle.
  for (genvar idx = 0; idx < MSHR_ENTRIES; idx++) begin : g_buffer
    logic       take_dc;
    logic       take_sc;
    logic       take_beat;
    logic       low_en;
    logic       high_en;
    line_data_t line_d;

    assign take_dc   = coh_mshr_lookup_dc_rsp.valid && coh_mshr_lookup_dc_rsp.hit
                    && (coh_mshr_lookup_dc_rsp.mshr == mshr_idx_t'(idx));
    assign take_sc   = coh_mshr_lookup_sc_rsp.valid && coh_mshr_lookup_sc_rsp.hit
                    && (coh_mshr_lookup_sc_rsp.mshr == mshr_idx_t'(idx));
    assign take_beat = grant_valid && (grant_idx == mshr_idx_t'(idx));
    assign low_en = (idx < ENTRIES) && (take_dc || take_sc || (take_beat && !l2_mshr_grant.beat));
    assign high_en = (idx < ENTRIES) && (take_dc || take_sc || (take_beat && l2_mshr_grant.beat));
    assign line_d    = take_dc ? coh_mshr_lookup_dc_rsp.data
                     : take_sc ? coh_mshr_lookup_sc_rsp.data
                     : {l2_mshr_grant.data, l2_mshr_grant.data};

    always_ff @(posedge clk_i) begin
      if (low_en) begin
        buffer_q[idx][0+:HALF_LINE_W] <= line_d[0+:HALF_LINE_W];
      end
      if (high_en) begin
        buffer_q[idx][HALF_LINE_W+:HALF_LINE_W] <= line_d[HALF_LINE_W+:HALF_LINE_W];
      end
    end
  end

endmodule
