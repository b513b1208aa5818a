// ============================================================================
// wd_cover_rvt.sv  Recovery cover points by checkpointed base state
// ============================================================================

module wd_cover_rvt
  import wd_pkg::*;
  import wd_rvt_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input wd_recover_t  core_rvt_recover,
    input wd_flush_t    core_rvt_flush,
    input logic         ckpt_rvt_rd_valid,
    input wd_ckpt_row_t ckpt_rvt_rd_row
);

  logic recovering;

  assign recovering = core_rvt_recover.valid && !core_rvt_flush.valid && ckpt_rvt_rd_valid;

  // ==========================================================================
  // Base order in a row: sp, gp, tp, s0
  // ==========================================================================

  c_recover_sp_known :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    recovering && ckpt_rvt_rd_row.base[0].state == RS_KNOWN);

  c_recover_sp_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    recovering && ckpt_rvt_rd_row.base[0].state == RS_PENDING);

  c_recover_sp_unknown :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    recovering && ckpt_rvt_rd_row.base[0].state == RS_UNKNOWN);

  c_recover_gp_known :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    recovering && ckpt_rvt_rd_row.base[1].state == RS_KNOWN);

  c_recover_gp_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    recovering && ckpt_rvt_rd_row.base[1].state == RS_PENDING);

  c_recover_gp_unknown :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    recovering && ckpt_rvt_rd_row.base[1].state == RS_UNKNOWN);

  c_recover_tp_known :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    recovering && ckpt_rvt_rd_row.base[2].state == RS_KNOWN);

  c_recover_tp_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    recovering && ckpt_rvt_rd_row.base[2].state == RS_PENDING);

  c_recover_tp_unknown :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    recovering && ckpt_rvt_rd_row.base[2].state == RS_UNKNOWN);

  c_recover_s0_known :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    recovering && ckpt_rvt_rd_row.base[3].state == RS_KNOWN);

  c_recover_s0_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    recovering && ckpt_rvt_rd_row.base[3].state == RS_PENDING);

  c_recover_s0_unknown :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    recovering && ckpt_rvt_rd_row.base[3].state == RS_UNKNOWN);

endmodule
