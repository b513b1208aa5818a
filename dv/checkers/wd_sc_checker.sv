// ============================================================================
// wd_sc_checker.sv  Stack-cache protocol and invariant assertions
// ============================================================================

// bind wd_sc wd_sc_checker u_checker (.*);

module wd_sc_checker
  import wd_pkg::*;
  import wd_sc_pkg::*;
#(
    parameter int unsigned SETS = SC_SETS
) (
    // The checker looks at some fields of each port only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input wd_cache_rd_req_t [ NUM_SC_PORTS-1:0] eau_sc_rd_req,
    input logic             [ NUM_SC_PORTS-1:0] eau_sc_rd_kill,
    input wd_cache_rd_req_t [ NUM_SC_PORTS-1:0] lq_sc_rd_req,
    input logic             [ NUM_SC_PORTS-1:0] lq_sc_busy,
    input wd_cache_rd_rsp_t [ NUM_SC_PORTS-1:0] sc_lq_rd_rsp,
    input wd_cache_wr_req_t                     cb_sc_wr_req,
    input logic                                 sc_cb_wr_ready,
    input wd_cache_wr_rsp_t                     sc_cb_wr_rsp,
    input wd_miss_req_t     [SC_MISS_PORTS-1:0] sc_mhu_miss,
    input wd_miss_rsp_t     [SC_MISS_PORTS-1:0] mhu_sc_miss_rsp,
    input wd_coh_req_t                          mhu_sc_coh_req,
    input logic                                 sc_mhu_coh_ready,
    input wd_coh_rsp_t                          sc_mhu_coh_rsp,
    input wd_fill_req_t                         mhu_sc_fill,
    input logic                                 sc_mhu_fill_ready,
    input wd_fill_done_t                        sc_mhu_fill_done,
    input wd_victim_t                           sc_mhu_victim,

    // Internal
    input sc_types#(SETS)::sc_tag_t       [        SETS-1:0][SC_WAYS-1:0] tags_all_tag,
    input wd_mesi_e                       [        SETS-1:0][SC_WAYS-1:0] tags_all_state,
    input line_addr_t                     [NUM_SC_PORTS-1:0]              port_lookup_line,
    input sc_lookup_t                     [NUM_SC_PORTS-1:0]              port_lookup,
    input sc_banks_t                      [NUM_SC_PORTS-1:0]              port_data_banks,
    input line_addr_t                                                     maint_lookup_line,
    input sc_lookup_t                                                     maint_lookup,
    input sc_types#(SETS)::sc_state_upd_t                                 coh_tags_upd,
    input sc_types#(SETS)::sc_state_upd_t                                 fill_tags_inv,
    input sc_types#(SETS)::sc_install_t                                   fill_tags_install,
    input sc_types#(SETS)::sc_steal_t                                     coh_top_steal,
    input logic                                                           fill_all_busy,
    input line_addr_t                                                     fill_all_line
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Properties named env_ check what the stack cache requires of its
  // requesters; those named a_ check the stack cache itself.

  typedef sc_types#(SETS) sc_types_t;
  typedef sc_types#(SETS)::sc_set_t sc_set_t;

  // ==========================================================================
  // Reference tag compare
  // ==========================================================================

  function automatic sc_ways_t ref_hit_ways(line_addr_t line);
    sc_ways_t ways;
    for (int way = 0; way < SC_WAYS; way++) begin
      ways[way] = (tags_all_state[sc_types_t::sc_line_set(line)][way] != MESI_I) &&
          (tags_all_tag[sc_types_t::sc_line_set(line)][way] == sc_types_t::sc_line_tag(line));
    end
    return ways;
  endfunction

  function automatic logic lookup_matches(line_addr_t line, sc_lookup_t result);
    sc_ways_t ways;
    ways = ref_hit_ways(line);
    if (result.hit != (|ways)) begin
      return 1'b0;
    end
    if (!result.hit) begin
      return result.state == MESI_I;
    end
    return ways[result.way] && (result.state == tags_all_state[sc_types_t::sc_line_set(
        line
    )][result.way]);
  endfunction

  // ==========================================================================
  // Reset
  // ==========================================================================

  // Reset is sampled here on purpose, to check the ports in and after reset
  /* verilator lint_off SYNCASYNCNET */
  a_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !sc_cb_wr_ready && !sc_mhu_coh_ready &&
                                                !sc_mhu_fill_ready);
  /* verilator lint_on SYNCASYNCNET */

  // ==========================================================================
  // Tag array invariants
  // ==========================================================================

  for (genvar set = 0; set < SETS; set++) begin : g_set
    for (genvar way_a = 0; way_a < SC_WAYS; way_a++) begin : g_way_a
      for (genvar way_b = way_a + 1; way_b < SC_WAYS; way_b++) begin : g_way_b
        a_unique_tag :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          !((tags_all_state[set][way_a] != MESI_I) && (tags_all_state[set][way_b] != MESI_I) &&
            (tags_all_tag[set][way_a] == tags_all_tag[set][way_b])));
      end

      // A dirty line loses M only through a coherence request or as a victim
      a_dirty_leaves_by_coh_or_victim :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        (tags_all_state[set][way_a] == MESI_M) ##1 (tags_all_state[set][way_a] != MESI_M) |->
        $past(
          coh_tags_upd.valid && (coh_tags_upd.set == sc_set_t'(set)) &&
              (coh_tags_upd.way == sc_way_t'(way_a))
      ) || $past(
          fill_tags_inv.valid && (fill_tags_inv.set == sc_set_t'(set)) &&
              (fill_tags_inv.way == sc_way_t'(way_a))
      ));
    end
  end

  // ==========================================================================
  // Lookups
  // ==========================================================================

  for (genvar port = 0; port < NUM_SC_PORTS; port++) begin : g_lookup
    a_port_hit_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
        ref_hit_ways(port_lookup_line[port])
    ));

    a_port_lookup_correct :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_matches(
        port_lookup_line[port], port_lookup[port]
    ));
  end

  a_maint_hit_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      ref_hit_ways(maint_lookup_line)
  ));

  a_maint_lookup_correct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_matches(
      maint_lookup_line, maint_lookup
  ));

  // ==========================================================================
  // Read ports
  // ==========================================================================

  wd_cache_rd_req_t [NUM_SC_PORTS-1:0] lq_req_prev_q;
  logic             [NUM_SC_PORTS-1:0] early_req_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_req_prev_q    <= '0;
      early_req_prev_q <= '0;
    end else begin
      lq_req_prev_q <= lq_sc_rd_req;
      for (int port = 0; port < NUM_SC_PORTS; port++) begin
        early_req_prev_q[port] <= eau_sc_rd_req[port].valid;
      end
    end
  end

  for (genvar port = 0; port < NUM_SC_PORTS; port++) begin : g_rd
    env_one_requester :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(eau_sc_rd_req[port].valid && lq_sc_rd_req[port].valid));

    env_lq_announced :
    assert property (@(posedge clk_i) disable iff (!rst_ni) lq_sc_rd_req[port].valid |-> $past(
        lq_sc_busy[port]
    ));

    a_hit_reads_banks :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      (eau_sc_rd_req[port].valid || lq_sc_rd_req[port].valid) && port_lookup[port].hit |->
      port_data_banks[port] != '0);

    a_rsp_in_next_cycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sc_lq_rd_rsp[port].valid == ($past(
        eau_sc_rd_req[port].valid && rst_ni
    ) && !eau_sc_rd_kill[port] || $past(
        lq_sc_rd_req[port].valid && rst_ni
    )));

    a_rsp_tag :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sc_lq_rd_rsp[port].valid |->
      sc_lq_rd_rsp[port].tag == $past(
        eau_sc_rd_req[port].valid ? eau_sc_rd_req[port].tag : lq_sc_rd_req[port].tag
    ));

    a_conflict_no_hit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sc_lq_rd_rsp[port].valid && sc_lq_rd_rsp[port].conflict |->
      !sc_lq_rd_rsp[port].hit && !sc_mhu_miss[port].valid && !sc_lq_rd_rsp[port].miss_accepted);

    a_miss_iff_no_hit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sc_mhu_miss[port].valid == (sc_lq_rd_rsp[port].valid && !sc_lq_rd_rsp[port].hit &&
                                  !sc_lq_rd_rsp[port].conflict));

    a_miss_fields :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sc_mhu_miss[port].valid |->
      !sc_mhu_miss[port].want_m && sc_mhu_miss[port].to_stack &&
      (sc_mhu_miss[port].line ==
       $past(
        eau_sc_rd_req[port].valid ? eau_sc_rd_req[port].paddr[PALEN-1:LINE_OFF_W] :
                                         lq_sc_rd_req[port].paddr[PALEN-1:LINE_OFF_W]
    )));

    // The load queue reports the entry of a read squashed in E3 settled to
    // the MHU in the cycle after E4 only, so the miss must be presented
    // exactly one cycle after the E3 request, with its entry and line.
    a_lq_miss_next_cycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      lq_req_prev_q[port].valid
      |-> sc_lq_rd_rsp[port].valid && sc_lq_rd_rsp[port].tag == lq_req_prev_q[port].tag
          && sc_mhu_miss[port].valid == (!sc_lq_rd_rsp[port].hit && !sc_lq_rd_rsp[port].conflict)
          && (!sc_mhu_miss[port].valid
              || sc_mhu_miss[port].line == lq_req_prev_q[port].paddr[PALEN-1:LINE_OFF_W]));

    a_miss_only_after_req :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sc_mhu_miss[port].valid |-> lq_req_prev_q[port].valid || early_req_prev_q[port]);

    a_accept_only_on_miss :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sc_lq_rd_rsp[port].miss_accepted |->
      sc_mhu_miss[port].valid && mhu_sc_miss_rsp[port].accepted);
  end

  // ==========================================================================
  // Write port
  // ==========================================================================

  logic wr_accept;
  logic [2:0] wr_outstanding_q;

  assign wr_accept = cb_sc_wr_req.valid && sc_cb_wr_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_outstanding_q <= '0;
    end else begin
      wr_outstanding_q <= wr_outstanding_q + 3'(wr_accept) - 3'(sc_cb_wr_rsp.valid);
    end
  end

  a_wr_rsp_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sc_cb_wr_rsp.valid |-> wr_outstanding_q != '0);

  a_wr_three_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_outstanding_q <= 3'd3);

  a_wr_ready_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && (wr_outstanding_q == '0) |-> sc_cb_wr_ready);

  a_wr_miss_iff_not_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sc_mhu_miss[SC_WR_MISS_PORT].valid == (sc_cb_wr_rsp.valid && !sc_cb_wr_rsp.done));

  a_wr_miss_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sc_mhu_miss[SC_WR_MISS_PORT].valid |->
    sc_mhu_miss[SC_WR_MISS_PORT].want_m && sc_mhu_miss[SC_WR_MISS_PORT].to_stack);

  a_wr_accept_only_on_miss :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sc_cb_wr_rsp.valid && sc_cb_wr_rsp.miss_accepted |->
    !sc_cb_wr_rsp.done && mhu_sc_miss_rsp[SC_WR_MISS_PORT].accepted);

  // ==========================================================================
  // Coherence port
  // ==========================================================================

  logic                      coh_accept;
  logic [SC_COH_LATENCY-1:0] coh_accept_q;

  assign coh_accept = mhu_sc_coh_req.valid && sc_mhu_coh_ready;

  // Accepts still owed an answer. Reset clears them as it clears the coherence
  // pipeline, however short the reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coh_accept_q <= '0;
    end else begin
      coh_accept_q <= (coh_accept_q << 1) | SC_COH_LATENCY'(coh_accept);
    end
  end

  a_coh_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sc_mhu_coh_rsp.valid == coh_accept_q[SC_COH_LATENCY-1]);

  a_coh_state_on_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sc_mhu_coh_rsp.valid |-> sc_mhu_coh_rsp.hit == (sc_mhu_coh_rsp.state != MESI_I));

  env_coh_not_on_filling_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mhu_sc_coh_req.valid && fill_all_busy |-> mhu_sc_coh_req.line != fill_all_line);

  a_coh_dirty_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    coh_tags_upd.valid && (maint_lookup.state == MESI_M) |-> coh_top_steal.valid);

  // ==========================================================================
  // Fill port
  // ==========================================================================

  logic           fill_accept;
  logic     [1:0] fill_outstanding_q;
  sc_ways_t       fill_present;

  assign fill_accept  = mhu_sc_fill.valid && sc_mhu_fill_ready;
  assign fill_present = ref_hit_ways(mhu_sc_fill.line);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_outstanding_q <= '0;
    end else begin
      fill_outstanding_q <= fill_outstanding_q + 2'(fill_accept) - 2'(sc_mhu_fill_done.valid);
    end
  end

  a_fill_done_after_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sc_mhu_fill_done.valid |-> fill_outstanding_q != '0);

  a_fill_one_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_outstanding_q <= 2'd1);

  a_victim_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sc_mhu_victim.valid |-> sc_mhu_fill_done.valid && (sc_mhu_victim.state != MESI_I));

  a_dirty_victim_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_tags_inv.valid && (tags_all_state[fill_tags_inv.set][fill_tags_inv.way] == MESI_M) |=>
    sc_mhu_victim.valid && (sc_mhu_victim.state == MESI_M));

  a_install_over_clean :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_tags_install.valid |->
    (tags_all_state[fill_tags_install.set][fill_tags_install.way] inside {MESI_I, MESI_S}));

  env_fill_valid_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mhu_sc_fill.valid |-> mhu_sc_fill.state != MESI_I);

  env_fill_present_only_shared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_accept && (|fill_present) |->
    tags_all_state[sc_types_t::sc_line_set(
      mhu_sc_fill.line
  )][sc_way_encode(
      fill_present
  )] == MESI_S);

endmodule
