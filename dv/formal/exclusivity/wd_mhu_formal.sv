// ============================================================================
// wd_mhu_formal.sv  Cache exclusivity harness around the MHU
// ============================================================================

module wd_mhu_formal
  import wd_pkg::*;
  import wd_mhu_pkg::*;
(
    input logic clk_i,

    // Free choices, legalized below
    input logic                any_dc_miss,
    input logic                any_dc_miss_line,
    input logic                any_dc_miss_m,
    input logic                any_sc_miss,
    input logic                any_sc_miss_line,
    input logic                any_sc_miss_m,
    input logic                any_dc_coh_ready,
    input logic                any_sc_coh_ready,
    input logic                any_dc_fill_ready,
    input logic                any_sc_fill_ready,
    input logic                any_req_ready,
    input logic                any_srsp_ready,
    input logic                any_ack_ready,
    input logic                any_grant,
    input logic                any_grant_e,
    input mshr_idx_t           any_grant_id,
    input logic                any_evict_ack,
    input wb_idx_t             any_evict_id,
    input logic                any_snoop,
    input logic                any_snoop_line,
    input wd_l2_snp_op_e       any_snoop_op,

    // First-waiter reports, free
    input lq_idx_t       [NUM_LD_PIPES+NUM_SC_PORTS-1:0] any_miss_idx,
    input logic          [              LQ_ENTRIES-1:0] any_settled,
    input logic                                         any_atomic_done
);

  // ==========================================================================
  // Reduced sizes
  // ==========================================================================

  // Two lines and one-line caches, so every fill of the other line evicts.
  // The packages are read with one line-address bit, two MSHRs and four
  // writeback entries, which is every MSHR and writeback entry that two
  // lines can occupy. First-waiter reports are free inputs, so an installed
  // line is released at any time. Line data is left out, since exclusivity
  // does not depend on it.
  localparam int unsigned Entries = MSHR_ENTRIES;
  localparam int unsigned WbSlots = WB_ENTRIES;

  if ((LINE_ADDR_W != 1) || (MSHR_ENTRIES != 2) || (MSHR_W != 1) || (L2_ID_W != 2)
      || (WB_ENTRIES != 4) || (WB_W != 2) || (LQ_ENTRIES != 4) || (LQ_IDX_W != 2))
  begin : g_size_check
    $error("exclusivity harness needs the reduced package sizes");
  end

  function automatic line_addr_t line_of(logic which);
    return line_addr_t'(which);
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic [1:0] reset_count = 2'd0;
  logic       rst_n;

  always_ff @(posedge clk_i) begin
    if (reset_count != 2'd3) reset_count <= reset_count + 2'd1;
  end

  assign rst_n = reset_count != 2'd0;

  // ==========================================================================
  // Design under proof
  // ==========================================================================

  wd_miss_req_t   [NUM_MISS_PORTS-1:0] miss;
  wd_miss_rsp_t   [NUM_MISS_PORTS-1:0] miss_rsp;
  wd_mshr_wake_t                       wake;
  logic                                mshr_free;
  wd_line_inval_t [     NUM_INVAL-1:0] inval;
  logic                                lq_nc_ready;
  logic                                sq_nc_ready;
  wd_nc_rsp_t                          nc_rsp;
  wd_coh_req_t                         dc_coh_req;
  wd_coh_rsp_t                         dc_coh_rsp;
  wd_fill_req_t                        dc_fill;
  logic                                dc_fill_ready;
  wd_fill_done_t                       dc_fill_done;
  wd_victim_t                          dc_victim;
  // The victim choice is not modelled by the one-line caches
  /* verilator lint_off UNUSEDSIGNAL */
  wd_line_inval_t                      dc_hold;
  wd_way_hold_t   [MSHR_ENTRIES-1:0]   dc_load_hold;
  wd_way_hold_t   [MSHR_ENTRIES-1:0]   sc_load_hold;
  /* verilator lint_on UNUSEDSIGNAL */
  wd_coh_req_t                         sc_coh_req;
  wd_coh_rsp_t                         sc_coh_rsp;
  wd_fill_req_t                        sc_fill;
  logic                                sc_fill_ready;
  wd_fill_done_t                       sc_fill_done;
  wd_victim_t                          sc_victim;
  wd_l2_req_t                          l2_req;
  wd_l2_snp_t                          l2_snp;
  logic                                snp_ready;
  wd_l2_srsp_t                         l2_srsp;
  wd_l2_rsp_t                          l2_rsp;
  logic                                rsp_ready;
  wd_l2_ack_t                          l2_ack;

  wd_mhu #(
      .STACK_CACHE(1'b1)
  ) u_mhu (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cache_mhu_miss    (miss),
      .mhu_cache_miss_rsp(miss_rsp),
      .mhu_all_wake      (wake),
      .mhu_all_mshr_free (mshr_free),
      .mhu_all_inval     (inval),
      .lq_mhu_miss_idx   (any_miss_idx),
      .lq_mhu_settled    (any_settled),
      .cb_mhu_dc_write   ('0),
      .dc_cb_wr_rsp      ('0),
      .cb_mhu_sc_write   ('0),
      .sc_cb_wr_rsp      ('0),
      .sq_mhu_atomic_done(any_atomic_done),
      .dc_mhu_resv       ('0),
      .lq_mhu_nc_req     ('0),
      .mhu_lq_nc_ready   (lq_nc_ready),
      .sq_mhu_nc_req     ('0),
      .mhu_sq_nc_ready   (sq_nc_ready),
      .mhu_all_nc_rsp    (nc_rsp),
      .mhu_dc_coh_req    (dc_coh_req),
      .dc_mhu_coh_ready  (any_dc_coh_ready),
      .dc_mhu_coh_rsp    (dc_coh_rsp),
      .mhu_dc_fill       (dc_fill),
      .dc_mhu_fill_ready (dc_fill_ready),
      .dc_mhu_fill_done  (dc_fill_done),
      .dc_mhu_victim     (dc_victim),
      .mhu_dc_hold       (dc_hold),
      .mhu_dc_load_hold  (dc_load_hold),
      .mhu_sc_coh_req    (sc_coh_req),
      .sc_mhu_coh_ready  (any_sc_coh_ready),
      .sc_mhu_coh_rsp    (sc_coh_rsp),
      .mhu_sc_fill       (sc_fill),
      .sc_mhu_fill_ready (sc_fill_ready),
      .sc_mhu_fill_done  (sc_fill_done),
      .sc_mhu_victim     (sc_victim),
      .mhu_sc_load_hold  (sc_load_hold),
      .mhu_l2_req        (l2_req),
      .l2_mhu_req_ready  (any_req_ready),
      .l2_mhu_snp        (l2_snp),
      .mhu_l2_snp_ready  (snp_ready),
      .mhu_l2_srsp       (l2_srsp),
      .l2_mhu_srsp_ready (any_srsp_ready),
      .l2_mhu_rsp        (l2_rsp),
      .mhu_l2_rsp_ready  (rsp_ready),
      .mhu_l2_ack        (l2_ack),
      .l2_mhu_ack_ready  (any_ack_ready)
  );

  // ==========================================================================
  // One-line caches
  // ==========================================================================

  // Each cache changes state only through its coherence port and its fill
  // port, one of them a cycle. Coherence answers come a cycle after the
  // request is taken, in order.
  logic     dc_valid_q;
  logic     dc_line_q;
  wd_mesi_e dc_state_q;
  logic     sc_valid_q;
  logic     sc_line_q;
  wd_mesi_e sc_state_q;

  logic     dc_take;
  logic     sc_take;
  logic     dc_hit;
  logic     sc_hit;
  logic     dc_rsp_q;
  logic     dc_rsp_hit_q;
  wd_mesi_e dc_rsp_state_q;
  logic     sc_rsp_q;
  logic     sc_rsp_hit_q;
  wd_mesi_e sc_rsp_state_q;

  assign dc_take = rst_n && dc_coh_req.valid && any_dc_coh_ready;
  assign sc_take = rst_n && sc_coh_req.valid && any_sc_coh_ready;
  assign dc_hit  = dc_valid_q && (line_of(dc_line_q) == dc_coh_req.line);
  assign sc_hit  = sc_valid_q && (line_of(sc_line_q) == sc_coh_req.line);

  // Data-cache fill installs when taken; stack-cache fill a cycle later
  logic      sc_fill_pending_q;
  mshr_idx_t sc_fill_mshr_q;
  logic      sc_fill_line_q;
  wd_mesi_e  sc_fill_state_q;
  logic      dc_install;
  logic      sc_install;

  assign dc_fill_ready = rst_n && any_dc_fill_ready && !dc_take;
  assign sc_fill_ready = rst_n && any_sc_fill_ready && !sc_take && !sc_fill_pending_q;
  assign dc_install    = dc_fill.valid && dc_fill_ready;
  assign sc_install    = sc_fill_pending_q;

  always_comb begin
    dc_fill_done       = '0;
    dc_fill_done.valid = dc_install;
    dc_fill_done.mshr  = dc_fill.mshr;
    sc_fill_done       = '0;
    sc_fill_done.valid = sc_install;
    sc_fill_done.mshr  = sc_fill_mshr_q;
    dc_victim          = '0;
    dc_victim.valid    = dc_install && dc_valid_q && (line_of(dc_line_q) != dc_fill.line);
    dc_victim.line     = line_of(dc_line_q);
    dc_victim.state    = dc_state_q;
    sc_victim          = '0;
    sc_victim.valid    = sc_install && sc_valid_q && (sc_line_q != sc_fill_line_q);
    sc_victim.line     = line_of(sc_line_q);
    sc_victim.state    = sc_state_q;
    dc_coh_rsp         = '0;
    dc_coh_rsp.valid   = dc_rsp_q;
    dc_coh_rsp.hit     = dc_rsp_hit_q;
    dc_coh_rsp.state   = dc_rsp_state_q;
    sc_coh_rsp         = '0;
    sc_coh_rsp.valid   = sc_rsp_q;
    sc_coh_rsp.hit     = sc_rsp_hit_q;
    sc_coh_rsp.state   = sc_rsp_state_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      dc_valid_q        <= 1'b0;
      sc_valid_q        <= 1'b0;
      dc_rsp_q          <= 1'b0;
      sc_rsp_q          <= 1'b0;
      sc_fill_pending_q <= 1'b0;
    end else begin
      dc_rsp_q       <= dc_take;
      dc_rsp_hit_q   <= dc_hit;
      dc_rsp_state_q <= dc_hit ? dc_state_q : MESI_I;
      sc_rsp_q       <= sc_take;
      sc_rsp_hit_q   <= sc_hit;
      sc_rsp_state_q <= sc_hit ? sc_state_q : MESI_I;

      if (dc_take && dc_hit && dc_coh_req.inv) begin
        dc_valid_q <= 1'b0;
      end else if (dc_take && dc_hit && dc_coh_req.down) begin
        dc_state_q <= MESI_S;
      end else if (dc_install) begin
        dc_valid_q <= dc_fill.state != MESI_I;
        dc_line_q  <= dc_fill.line[0];
        dc_state_q <= dc_fill.state;
      end

      if (sc_fill.valid && sc_fill_ready) begin
        sc_fill_pending_q <= 1'b1;
        sc_fill_line_q    <= sc_fill.line[0];
        sc_fill_state_q   <= sc_fill.state;
        sc_fill_mshr_q    <= sc_fill.mshr;
      end else if (sc_install) begin
        sc_fill_pending_q <= 1'b0;
      end

      if (sc_take && sc_hit && sc_coh_req.inv) begin
        sc_valid_q <= 1'b0;
      end else if (sc_take && sc_hit && sc_coh_req.down) begin
        sc_state_q <= MESI_S;
      end else if (sc_install) begin
        sc_valid_q <= sc_fill_state_q != MESI_I;
        sc_line_q  <= sc_fill_line_q;
        sc_state_q <= sc_fill_state_q;
      end
    end
  end

  // ==========================================================================
  // Misses from both sides
  // ==========================================================================

  // A side misses on a line it does not hold, or upgrades a line it holds in S
  logic dc_miss_ok;
  logic sc_miss_ok;

  assign dc_miss_ok = !(dc_valid_q && (dc_line_q == any_dc_miss_line))
                   || (dc_state_q == MESI_S && any_dc_miss_m);
  assign sc_miss_ok = !(sc_valid_q && (sc_line_q == any_sc_miss_line))
                   || (sc_state_q == MESI_S && any_sc_miss_m);

  always_comb begin
    miss             = '0;
    miss[0].valid    = rst_n && any_dc_miss && dc_miss_ok;
    miss[0].line     = line_of(any_dc_miss_line);
    miss[0].want_m   = any_dc_miss_m;
    miss[0].to_stack = 1'b0;
    miss[1].valid    = rst_n && any_sc_miss && sc_miss_ok;
    miss[1].line     = line_of(any_sc_miss_line);
    miss[1].want_m   = any_sc_miss_m;
    miss[1].to_stack = 1'b1;
  end

  // ==========================================================================
  // L2
  // ==========================================================================

  // Requests in flight by MSHR, grants awaiting acknowledgement, evictions
  // awaiting their acknowledgement, snoops not yet answered
  logic          [Entries-1:0] out_q;
  logic          [Entries-1:0] out_line_q;
  logic          [Entries-1:0] out_m_q;
  logic          [Entries-1:0] open_q;
  logic          [WbSlots-1:0] evict_q;
  logic                        beat_q;
  mshr_idx_t                   beat_id_q;
  logic                        beat_e_q;
  logic                        snp_valid_q;
  logic                        snp_line_q;
  wd_l2_snp_op_e               snp_op_q;
  logic          [        1:0] snp_open_q  [2];

  function automatic logic line_granting(logic which);
    logic found;
    found = beat_q && (out_line_q[beat_id_q] == which);
    for (int id = 0; id < Entries; id++) begin
      if (open_q[id] && (out_line_q[id] == which)) found = 1'b1;
    end
    return found;
  endfunction

  logic grant_start;
  logic evict_start;
  logic snoop_raise;
  logic req_take;
  logic answer_done;
  logic answer_line;

  assign grant_start = rst_n && !beat_q && any_grant && out_q[any_grant_id]
                    && !(snp_valid_q && (snp_line_q == out_line_q[any_grant_id]))
                    && (snp_open_q[out_line_q[any_grant_id]] == 2'd0);
  assign evict_start = rst_n && !beat_q && !grant_start && any_evict_ack && evict_q[any_evict_id];
  assign snoop_raise = rst_n && !snp_valid_q && any_snoop && !line_granting(
      any_snoop_line
  ) && !(grant_start && (out_line_q[any_grant_id] == any_snoop_line));
  assign req_take = l2_req.valid && any_req_ready && (l2_req.op inside {L2_GETS, L2_GETM});
  assign answer_done = l2_srsp.valid && any_srsp_ready && l2_srsp.last
                    && (l2_srsp.op inside {SRSP_ACK, SRSP_ACK_DATA});
  assign answer_line = l2_srsp.line[0];

  always_comb begin
    l2_rsp = '0;
    if (beat_q) begin
      l2_rsp.valid = 1'b1;
      l2_rsp.op    = out_m_q[beat_id_q] ? RSP_GRANT_M : beat_e_q ? RSP_GRANT_E : RSP_GRANT_S;
      l2_rsp.id    = L2_ID_W'(beat_id_q);
      l2_rsp.beat  = 1'b1;
      l2_rsp.last  = 1'b1;
    end else if (grant_start) begin
      l2_rsp.valid = 1'b1;
      l2_rsp.op    = out_m_q[any_grant_id] ? RSP_GRANT_M
                   : any_grant_e ? RSP_GRANT_E : RSP_GRANT_S;
      l2_rsp.id    = L2_ID_W'(any_grant_id);
    end else if (evict_start) begin
      l2_rsp.valid = 1'b1;
      l2_rsp.op    = RSP_EVICT_ACK;
      l2_rsp.id    = L2_ID_W'(any_evict_id);
      l2_rsp.last  = 1'b1;
    end
    l2_snp       = '0;
    l2_snp.valid = snp_valid_q;
    l2_snp.line  = line_of(snp_line_q);
    l2_snp.op    = snp_op_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      out_q         <= '0;
      open_q        <= '0;
      evict_q       <= '0;
      beat_q        <= 1'b0;
      snp_valid_q   <= 1'b0;
      snp_open_q[0] <= 2'd0;
      snp_open_q[1] <= 2'd0;
    end else begin
      if (req_take) begin
        out_q[mshr_idx_t'(l2_req.id)]      <= 1'b1;
        out_line_q[mshr_idx_t'(l2_req.id)] <= l2_req.addr[LINE_OFF_W];
        out_m_q[mshr_idx_t'(l2_req.id)]    <= l2_req.op == L2_GETM;
      end

      if (grant_start) begin
        beat_q    <= 1'b1;
        beat_id_q <= any_grant_id;
        beat_e_q  <= any_grant_e;
      end else if (beat_q) begin
        beat_q            <= 1'b0;
        out_q[beat_id_q]  <= 1'b0;
        open_q[beat_id_q] <= 1'b1;
      end
      if (l2_ack.valid && any_ack_ready) begin
        open_q[mshr_idx_t'(l2_ack.id)] <= 1'b0;
      end

      if (l2_srsp.valid && any_srsp_ready && l2_srsp.last
          && (l2_srsp.op inside {SRSP_PUTM, SRSP_EVICT})) begin
        evict_q[wb_idx_t'(l2_srsp.id)] <= 1'b1;
      end
      if (evict_start) begin
        evict_q[any_evict_id] <= 1'b0;
      end

      if (snoop_raise) begin
        snp_valid_q <= 1'b1;
        snp_line_q  <= any_snoop_line;
        snp_op_q    <= any_snoop_op;
      end else if (snp_valid_q && snp_ready) begin
        snp_valid_q <= 1'b0;
      end
      for (int which = 0; which < 2; which++) begin
        snp_open_q[which] <= snp_open_q[which]
            + 2'(snp_valid_q && snp_ready && (snp_line_q == which[0]))
            - 2'(answer_done && (answer_line == which[0]));
      end
    end
  end

  // ==========================================================================
  // Reach
  // ==========================================================================

  // A line the data cache gave up to an MSHR lookup, later installed in the
  // stack cache, shows that migration is reached
  logic [1:0] dc_gave_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      dc_gave_q <= '0;
    end else if (dc_take && dc_hit && dc_coh_req.inv && !dc_coh_req.snoop) begin
      dc_gave_q[dc_line_q] <= 1'b1;
    end
  end

  c_migrated :
  cover property (@(posedge clk_i) (reset_count >= 2'd2) && sc_install && dc_gave_q[sc_fill_line_q]);

  c_both_full :
  cover property (@(posedge clk_i) (reset_count >= 2'd2) && dc_valid_q && sc_valid_q);

  c_snoop_data :
  cover property (@(posedge clk_i) (reset_count >= 2'd2) && answer_done && (l2_srsp.op == SRSP_ACK_DATA));

  // ==========================================================================
  // Helper invariants for induction
  // ==========================================================================

  // Read from the MHU by hierarchical reference. Each holds in every state
  // reachable from reset, and together they make exclusivity inductive.
  mshr_entry_t [Entries-1:0] entry;
  logic                      live;
  logic                      dc_filling;
  mshr_idx_t                 dc_filling_idx;
  logic                      sc_filling;
  mshr_idx_t                 sc_filling_idx;

  assign entry          = u_mhu.u_mshr.entry_q;
  assign live           = reset_count != 2'd0;
  assign dc_filling     = u_mhu.u_mshr.dc_fill_active_q;
  assign dc_filling_idx = u_mhu.u_mshr.dc_fill_idx_q;
  assign sc_filling     = u_mhu.u_mshr.sc_fill_active_q;
  assign sc_filling_idx = u_mhu.u_mshr.sc_fill_idx_q;

  function automatic logic side_holds(logic stack, line_addr_t line);
    return stack ? (sc_valid_q && (line_of(sc_line_q) == line))
                 : (dc_valid_q && (line_of(dc_line_q) == line));
  endfunction

  always_comb begin
    if (live) begin
      for (int idx = 0; idx < Entries; idx++) begin
        // only the two lines of the harness
        if (entry[idx].phase != MS_FREE) begin
          assert (entry[idx].line == line_of(entry[idx].line[0]));
        end

        // one MSHR a line
        for (int other = idx + 1; other < Entries; other++) begin
          assert (!((entry[idx].phase != MS_FREE) && (entry[other].phase != MS_FREE)
                    && (entry[idx].line == entry[other].line)));
        end

        // Once the other cache has been looked up, the line stays out of it
        // until the MSHR is freed.
        if (!(entry[idx].phase inside {MS_FREE, MS_LOOKUP})) begin
          assert (!side_holds(!entry[idx].to_stack, entry[idx].line));
        end

        // fill ports
        assert (((entry[idx].phase == MS_FILLING) && !entry[idx].to_stack)
                == (dc_filling && (dc_filling_idx == mshr_idx_t'(idx))));
        assert (((entry[idx].phase == MS_FILLING) && entry[idx].to_stack)
                == (sc_filling && (sc_filling_idx == mshr_idx_t'(idx))));

        // L2 requests and grants
        assert (out_q[idx] == (entry[idx].phase inside {MS_WAIT, MS_BEAT}));
        if (out_q[idx]) begin
          assert (line_of(out_line_q[idx]) == entry[idx].line);
        end
      end

      a_beat :
      assert (!beat_q || (entry[beat_id_q].phase == MS_BEAT));
      a_request_held :
      assert (!u_mhu.u_mshr.u_arb.get_held_q
              || (entry[u_mhu.u_mshr.u_arb.get_held_idx_q].phase == MS_REQUEST));

      // stack-cache fill in the cache
      a_sc_fill_pending :
      assert (sc_fill_pending_q == u_mhu.u_mshr.sc_fill_taken_q);
      a_sc_fill_taken :
      assert (!u_mhu.u_mshr.sc_fill_taken_q || sc_filling);
      if (sc_fill_pending_q) begin
        a_sc_fill_line :
        assert ((sc_fill_mshr_q == sc_filling_idx)
                && (line_of(sc_fill_line_q) == entry[sc_fill_mshr_q].line));
      end

      // coherence answers in flight, one a cycle at most
      a_dc_answer_count :
      assert ((u_mhu.u_snoop.dc_tail_q - u_mhu.u_snoop.dc_head_q) == COH_PTR_W'(dc_rsp_q));
      a_sc_answer_count :
      assert ((u_mhu.u_snoop.sc_tail_q - u_mhu.u_snoop.sc_head_q) == COH_PTR_W'(sc_rsp_q));
      if (dc_rsp_q && !u_mhu.u_snoop.dc_head.snoop) begin
        a_dc_answer_owner :
        assert (entry[u_mhu.u_snoop.dc_head.mshr].to_stack
                ? (entry[u_mhu.u_snoop.dc_head.mshr].phase == MS_PROBE)
                : (entry[u_mhu.u_snoop.dc_head.mshr].own_read inside {OWN_SENT, OWN_STALE}));
      end
      if (sc_rsp_q && !u_mhu.u_snoop.sc_head.snoop) begin
        a_sc_answer_owner :
        assert (!entry[u_mhu.u_snoop.sc_head.mshr].to_stack
                ? (entry[u_mhu.u_snoop.sc_head.mshr].phase == MS_PROBE)
                : (entry[u_mhu.u_snoop.sc_head.mshr].own_read inside {OWN_SENT, OWN_STALE}));
      end
    end
  end

  // ==========================================================================
  // Property
  // ==========================================================================

  // No line is valid in both caches once reset has been applied
  a_exclusive :
  assert property (@(posedge clk_i)
    !(live && dc_valid_q && sc_valid_q && (dc_line_q == sc_line_q)));

endmodule
