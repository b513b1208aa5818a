// ============================================================================
// wd_eau_checker.sv  Early address unit assertions
// ============================================================================

// bind wd_eau wd_eau_checker #(.FED(FED), .STACK_CACHE(STACK_CACHE)) u_checker (.*);

module wd_eau_checker
  import wd_pkg::*;
  import wd_fed_pkg::*;
  import wd_eau_pkg::*;
#(
    parameter bit FED         = 1'b1,
    parameter bit STACK_CACHE = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports; the checker reads only some fields of each
    /* verilator lint_off UNUSEDSIGNAL */
    input wd_t2_mem_t          [   DEC_WIDTH-1:0] rvt_eau_mem_t2,
    input wd_ctrl_t                               regs_eau_ctrl,
    input wd_claim_t           [   DEC_WIDTH-1:0] eau_core_claim_d4,
    input wd_claim_ld_t        [   DEC_WIDTH-1:0] eau_lq_claim_d4,
    input wd_cache_rd_req_t    [NUM_SC_PORTS-1:0] eau_sc_rd_req,
    input logic                [NUM_SC_PORTS-1:0] eau_sc_rd_kill,
    input logic                [NUM_SC_PORTS-1:0] lq_eau_sc_busy,
    input wd_early_dc_req_t                       eau_lq_dc_req,
    input logic                                   lq_eau_dc_ready,
    input logic                                   sq_eau_empty,
    input wd_cb_probe_t        [   DEC_WIDTH-1:0] eau_cb_probe_d4,
    input wd_utlb_refill_req_t                    eau_dtlb_refill_req,
    /* verilator lint_on UNUSEDSIGNAL */

    // Internal
    input logic                                             kill_any,
    input logic                                             holdoff_q,
    input wd_eau_dec_t    [   DEC_WIDTH-1:0]                dec_d3,
    input wd_eau_d4_t     [   DEC_WIDTH-1:0]                d4_q,
    input logic           [   DEC_WIDTH-1:0]                load_d4,
    input logic           [   DEC_WIDTH-1:0]                checked_d4,
    input logic           [   DEC_WIDTH-1:0]                claim_d4,
    input logic           [   DEC_WIDTH-1:0]                store_open_d4,
    input logic           [   DEC_WIDTH-1:0]                store_overlap_d4,
    input logic                                             store_overflow_d4,
    input logic           [   DEC_WIDTH-1:0]                port_valid_d3,
    input logic           [   DEC_WIDTH-1:0][SC_PORT_W-1:0] port_idx_d3,
    input logic           [   DEC_WIDTH-1:0]                eiq_push_d4,
    input logic           [   DEC_WIDTH-1:0][   RANK_W-1:0] eiq_rank_d4,
    input logic           [   DEC_WIDTH-1:0]                eiq_room_d4,
    input wd_eau_sc_src_t [NUM_SC_PORTS-1:0]                sc_src_q
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_reset_quiet :
  assert property (
    @(posedge clk_i)
    !rst_ni |-> (eau_lq_claim_d4 == '0) && (eau_sc_rd_kill == '0) && !eau_lq_dc_req.valid &&
      !eau_dtlb_refill_req.valid && !eau_sc_rd_req[0].valid && !eau_sc_rd_req[1].valid)
  else $error("early address unit drives a request during reset");

  // ==========================================================================
  // Claim
  // ==========================================================================

  for (genvar slot = 0; slot < DEC_WIDTH; slot++) begin : g_slot

    a_claim_matches_core :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      eau_lq_claim_d4[slot].valid |->
        eau_core_claim_d4[slot].valid && eau_core_claim_d4[slot].claimed &&
        (eau_core_claim_d4[slot].lq_idx == eau_lq_claim_d4[slot].lq_idx))
    else $error("slot %0d: load-queue claim without a core claim", slot);

    a_core_claim_is_load :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      eau_core_claim_d4[slot].valid |-> d4_q[slot].valid && d4_q[slot].is_load)
    else $error("slot %0d: claim answer for a uop that is not a load", slot);

    a_claimed_only_when_reported :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      eau_core_claim_d4[slot].claimed |-> eau_lq_claim_d4[slot].valid)
    else $error("slot %0d: core told of a claim the load queue did not get", slot);

    // Every claimed load passed translation, checks and the store rule
    a_claim_checked :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      claim_d4[slot] |->
        checked_d4[slot] && d4_q[slot].addr_known && d4_q[slot].tlb_hit &&
        !d4_q[slot].fault && !d4_q[slot].noncache && !d4_q[slot].crosses &&
        regs_eau_ctrl.early_en && !holdoff_q && !kill_any)
    else $error("slot %0d: claim of a load that failed a check", slot);

    // A claimed load never passes an older store that is open or overlaps it
    a_claim_store_safe :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      claim_d4[slot] |-> !store_open_d4[slot] && !store_overlap_d4[slot] && !store_overflow_d4)
    else $error("slot %0d: claim past an unresolved, overlapping or uncounted store", slot);

    if (!FED) begin : g_no_fed
      a_claim_store_free :
      assert property (
        @(posedge clk_i) disable iff (!rst_ni)
        claim_d4[slot] |-> sq_eau_empty && !d4_q[slot].group_store)
      else $error("slot %0d: claim with a store in flight", slot);

      a_no_probe :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !eau_cb_probe_d4[slot].valid)
      else $error("slot %0d: commit-buffer probe without the disambiguator", slot);
    end else begin : g_fed
      a_probe_claim :
      assert property (
        @(posedge clk_i) disable iff (!rst_ni)
        claim_d4[slot] |-> eau_cb_probe_d4[slot].valid &&
          (eau_cb_probe_d4[slot].paddr == eau_lq_claim_d4[slot].paddr))
      else $error("slot %0d: claim without a commit-buffer probe of its address", slot);
    end

    a_claim_device :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      eau_lq_claim_d4[slot].valid |-> !eau_lq_claim_d4[slot].paddr[PA_IO_BIT])
    else $error("slot %0d: claim of a device address", slot);

    // The EIQ takes a load only when it has room
    a_eiq_room :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      eiq_push_d4[slot] |-> eiq_room_d4[eiq_rank_d4[slot]])
    else $error("slot %0d: EIQ push without room", slot);

    // The tracker and the decode pipe agree on every memory uop
    a_pipe_aligned :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      rvt_eau_mem_t2[slot].valid && !kill_any |-> dec_d3[slot].valid)
    else $error("slot %0d: tracker uop in D+3 that decode did not see", slot);

    a_store_index :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      rvt_eau_mem_t2[slot].valid && rvt_eau_mem_t2[slot].is_store && !kill_any |->
        dec_d3[slot].sq_uop && (dec_d3[slot].sq_idx == rvt_eau_mem_t2[slot].sq_idx))
    else $error("slot %0d: store-queue index differs between tracker and decode", slot);

    a_no_claim_unknown :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      load_d4[slot] && !d4_q[slot].addr_known |-> !claim_d4[slot])
    else $error("slot %0d: claim of a load without an address", slot);

    for (genvar other = slot + 1; other < DEC_WIDTH; other++) begin : g_pair
      a_port_once :
      assert property (
        @(posedge clk_i) disable iff (!rst_ni)
        port_valid_d3[slot] && port_valid_d3[other] |->
          (port_idx_d3[slot] != port_idx_d3[other]))
      else $error("slots %0d and %0d picked the same port", slot, other);
    end
  end

  // ==========================================================================
  // Stack-cache ports
  // ==========================================================================

  for (genvar port = 0; port < NUM_SC_PORTS; port++) begin : g_port

    a_port_not_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) eau_sc_rd_req[port].valid |-> !$past(
        lq_eau_sc_busy[port]
    ))
    else $error("port %0d: early read on a port the load queue announced", port);

    a_kill_after_req :
    assert property (@(posedge clk_i) disable iff (!rst_ni) eau_sc_rd_kill[port] |-> $past(
        eau_sc_rd_req[port].valid
    ))
    else $error("port %0d: kill without a request", port);

    a_claimed_read_kept :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      eau_sc_rd_req[port].valid && !sc_src_q[port].from_eiq && claim_d4[sc_src_q[port].slot]
        |=> !eau_sc_rd_kill[port])
    else $error("port %0d: read of a claimed load was killed", port);

    a_unclaimed_read_killed :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      eau_sc_rd_req[port].valid && !sc_src_q[port].from_eiq && !claim_d4[sc_src_q[port].slot]
        |=> eau_sc_rd_kill[port])
    else $error("port %0d: read of an unclaimed load was not killed", port);

    a_early_tag :
    assert property (
      @(posedge clk_i) disable iff (!rst_ni)
      eau_sc_rd_req[port].valid |-> eau_sc_rd_req[port].tag.early)
    else $error("port %0d: early read without the early tag", port);

    if (!STACK_CACHE) begin : g_no_sc
      a_no_sc_req :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !eau_sc_rd_req[port].valid)
      else $error("port %0d: stack-cache read without a stack cache", port);
    end
  end

  // ==========================================================================
  // Data-cache offer
  // ==========================================================================

  // Pushes are younger than the offered entry, so only an accept or a kill
  // may change it
  a_dc_offer_stable :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    eau_lq_dc_req.valid && !lq_eau_dc_ready && !kill_any ##1 !kill_any |->
      eau_lq_dc_req.valid && (eau_lq_dc_req.lq_idx == $past(
      eau_lq_dc_req.lq_idx
  )) && (eau_lq_dc_req.paddr == $past(
      eau_lq_dc_req.paddr
  )))
  else $error("early data-cache offer withdrawn or changed before it was taken");

  a_dc_offer_cacheable :
  assert property (
    @(posedge clk_i) disable iff (!rst_ni)
    eau_lq_dc_req.valid |-> !eau_lq_dc_req.paddr[PA_IO_BIT])
  else $error("early data-cache offer to a device address");

  // ==========================================================================
  // Cover
  // ==========================================================================

  c_claim_port :
  cover property (@(posedge clk_i) disable iff (!rst_ni) claim_d4[0] && d4_q[0].port_valid);

  c_claim_eiq :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |eiq_push_d4);

  c_dc_offer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eau_lq_dc_req.valid && lq_eau_dc_ready);

endmodule
