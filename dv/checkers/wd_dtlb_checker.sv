// ============================================================================
// wd_dtlb_checker.sv  Timing and protocol invariants of the DTLB
// ============================================================================
// bind wd_dtlb wd_dtlb_checker u_checker (.*);

// A checker reads only the fields it checks, and uses the reset both in its
// own flops and to disable its properties.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off SYNCASYNCNET */
module wd_dtlb_checker
  import wd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input wd_dtlb_req_t        [NUM_LD_PIPES-1:0] lq_dtlb_req,
    input wd_dtlb_rsp_t        [NUM_LD_PIPES-1:0] dtlb_lq_rsp,
    input wd_dtlb_req_t                           sq_dtlb_req,
    input wd_dtlb_rsp_t                           dtlb_sq_rsp,
    input wd_utlb_refill_req_t                    eau_dtlb_refill_req,
    input wd_utlb_refill_rsp_t                    dtlb_eau_refill_rsp,
    input logic                                   dtlb_all_wake,
    input wd_tlb_flush_t                          dtlb_eau_flush,
    input logic                [   TLB_GEN_W-1:0] dtlb_eau_gen,
    input wd_sfence_t                             core_dtlb_sfence,
    input logic                                   dtlb_core_sfence_done,
    input logic                                   sq_dtlb_drained,
    input wd_ptw_req_t                            dtlb_ptw_req,
    input logic                                   ptw_dtlb_req_ready,

    // internal
    input logic                    walk_end,
    input logic                    walk_start,
    input logic                    flush_apply,
    input logic                    install,
    input logic [DTLB_ENTRIES-1:0] valid_q
);

  // ==========================================================================
  // Reset
  // ==========================================================================

  a_quiet_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !dtlb_ptw_req.valid && !dtlb_core_sfence_done && !dtlb_all_wake
                && !dtlb_eau_flush.valid);

  // ==========================================================================
  // Lookup timing
  // ==========================================================================

  for (genvar pipe = 0; pipe < NUM_LD_PIPES; pipe++) begin : g_pipe
    a_lq_rsp_next_cycle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dtlb_lq_rsp[pipe].valid == $past(
        lq_dtlb_req[pipe].valid
    ));

    a_lq_one_fault :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dtlb_lq_rsp[pipe].valid |-> !(dtlb_lq_rsp[pipe].page_fault
                                    && dtlb_lq_rsp[pipe].access_fault));

    a_lq_fault_is_hit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      dtlb_lq_rsp[pipe].page_fault || dtlb_lq_rsp[pipe].access_fault
        |-> dtlb_lq_rsp[pipe].hit);
  end

  a_sq_rsp_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dtlb_sq_rsp.valid == $past(
      sq_dtlb_req.valid
  ));

  a_refill_rsp_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dtlb_eau_refill_rsp.valid == $past(
      eau_dtlb_refill_req.valid
  ));

  a_refill_gen_echo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dtlb_eau_refill_rsp.valid |-> dtlb_eau_refill_rsp.gen == $past(
      eau_dtlb_refill_req.gen
  ));

  // ==========================================================================
  // Walk port
  // ==========================================================================

  logic walk_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_open_q <= 1'b0;
    end else if (walk_start) begin
      walk_open_q <= 1'b1;
    end else if (walk_end) begin
      walk_open_q <= 1'b0;
    end
  end

  a_one_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_start |-> !walk_open_q);

  a_walk_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dtlb_ptw_req.valid && !ptw_dtlb_req_ready |=> dtlb_ptw_req.valid
                                                  && $stable(
      dtlb_ptw_req.vpn
  ) && $stable(
      dtlb_ptw_req.asid
  ));

  a_wake_after_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_end |-> ##2 dtlb_all_wake);

  a_wake_only_after_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dtlb_all_wake |-> $past(walk_end && rst_ni, 2) && $past(rst_ni));

  a_install_at_walk_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni) install |-> walk_end && !flush_apply);

  // ==========================================================================
  // sfence.vma
  // ==========================================================================

  a_flush_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_apply |-> $past(
      sq_dtlb_drained
  ) && core_dtlb_sfence.valid);

  a_done_after_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dtlb_core_sfence_done |-> $past(
      flush_apply
  ) && core_dtlb_sfence.valid);

  a_gen_steps_with_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dtlb_eau_flush.valid |-> dtlb_eau_gen == $past(
      dtlb_eau_gen
  ) + 1'b1);

  a_gen_steady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dtlb_eau_flush.valid |-> $stable(
      dtlb_eau_gen
  ));

  a_flush_all_empties :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_apply && core_dtlb_sfence.satp_write |=> valid_q == '0 || $past(
      install
  ));

endmodule
/* verilator lint_on SYNCASYNCNET */
/* verilator lint_on UNUSEDSIGNAL */
