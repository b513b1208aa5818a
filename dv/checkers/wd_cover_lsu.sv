// ============================================================================
// wd_cover_lsu.sv  Fault, replay and port cover points
// ============================================================================

module wd_cover_lsu
  import wd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input wd_result_t  [NUM_RESULTS-1:0] lsu_core_result,
    input wd_st_done_t                   lsu_core_st_done,
    input wd_replay_t                    lsu_core_replay,
    input logic                          lsu_core_buserr_irq,
    input wd_l2_snp_t                    l2_lsu_snp,
    input logic                          lsu_l2_snp_ready,
    input wd_l2_rsp_t                    l2_lsu_rsp,
    input logic                          lsu_l2_rsp_ready
);

  // ==========================================================================
  // Fault kinds
  // ==========================================================================

  function automatic logic load_fault(wd_result_t [NUM_RESULTS-1:0] result, wd_exc_e cause);
    logic seen;
    seen = 1'b0;
    for (int port = 0; port < NUM_RESULTS; port++) begin
      seen |= result[port].valid && result[port].exc && (result[port].cause == cause);
    end
    return seen;
  endfunction

  function automatic logic store_fault(wd_st_done_t done, wd_exc_e cause);
    return done.valid && done.exc && (done.cause == cause);
  endfunction

  c_load_page_fault :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    load_fault(lsu_core_result, EXC_LD_PAGE));

  c_load_access_fault :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    load_fault(lsu_core_result, EXC_LD_ACCESS));

  // Misaligned loads are done in hardware, so a misaligned LR is the only
  // load that reports the misaligned cause, on the store-completion port
  c_lr_misaligned :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    store_fault(lsu_core_st_done, EXC_LD_MISALIGNED));

  c_store_page_fault :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    store_fault(lsu_core_st_done, EXC_ST_PAGE));

  c_store_access_fault :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    store_fault(lsu_core_st_done, EXC_ST_ACCESS));

  c_store_misaligned :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    store_fault(lsu_core_st_done, EXC_ST_MISALIGNED));

  c_bus_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lsu_core_buserr_irq);

  c_l2_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    l2_lsu_rsp.valid && lsu_l2_rsp_ready && l2_lsu_rsp.error);

  // ==========================================================================
  // Replay and snoop back-pressure
  // ==========================================================================

  c_replay :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lsu_core_replay.valid);

  c_snoop_held :
  cover property (@(posedge clk_i) disable iff (!rst_ni) l2_lsu_snp.valid && !lsu_l2_snp_ready);

endmodule
