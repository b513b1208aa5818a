// ============================================================================
// wd_cover_regs.sv  Resolution and claim cause cover points
// ============================================================================

module wd_cover_regs
  import wd_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input wd_evt_rvt_t rvt_regs_evt,
    input wd_evt_eau_t eau_regs_evt
);

  // ==========================================================================
  // Loads not resolved at decode
  // ==========================================================================

  c_res_early :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rvt_regs_evt.ld_all_early != '0);

  c_res_unknown :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rvt_regs_evt.ld_all_unknown != '0);

  c_res_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rvt_regs_evt.ld_all_pending != '0);

  c_res_untracked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rvt_regs_evt.ld_all_untracked != '0);

  // ==========================================================================
  // Claims and drop causes
  // ==========================================================================

  c_claim :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eau_regs_evt.claim != '0);

  c_drop_utlb_miss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eau_regs_evt.drop_utlb_miss != '0);

  c_drop_fault :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eau_regs_evt.drop_fault != '0);

  c_drop_cross :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eau_regs_evt.drop_cross != '0);

  c_drop_noncache :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eau_regs_evt.drop_noncache != '0);

  c_drop_unresolved :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eau_regs_evt.drop_unresolved != '0);

  c_drop_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eau_regs_evt.drop_overlap != '0);

  c_drop_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eau_regs_evt.drop_overflow != '0);

  c_drop_eiq_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eau_regs_evt.drop_eiq_full != '0);

  c_drop_holdoff :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eau_regs_evt.drop_holdoff != '0);

  c_drop_disabled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) eau_regs_evt.drop_disabled != '0);

endmodule
