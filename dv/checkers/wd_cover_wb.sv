// ============================================================================
// wd_cover_wb.sv  Snoop and occupancy cover points of the writeback buffer
// ============================================================================

module wd_cover_wb
  import wd_pkg::*;
  import wd_mhu_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    input wb_entry_t [WB_ENTRIES-1:0] entry_q,
    input snoop_probe_t               snoop_wb_probe
);

  function automatic logic snooped(wb_entry_t [WB_ENTRIES-1:0] entries, snoop_probe_t probe,
                                   wb_phase_e phase, wd_l2_snp_op_e op);
    logic seen;
    seen = 1'b0;
    for (int idx = 0; idx < WB_ENTRIES; idx++) begin
      seen |= probe.valid && (probe.op == op) && (entries[idx].phase == phase)
           && (entries[idx].line == probe.line);
    end
    return seen;
  endfunction

  logic all_busy;
  logic all_free;

  always_comb begin
    all_busy = 1'b1;
    all_free = 1'b1;
    for (int idx = 0; idx < WB_ENTRIES; idx++) begin
      all_busy &= entry_q[idx].phase != WB_FREE;
      all_free &= entry_q[idx].phase == WB_FREE;
    end
  end

  // ==========================================================================
  // Occupancy
  // ==========================================================================

  c_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) all_busy);

  c_drained :
  cover property (@(posedge clk_i) disable iff (!rst_ni) all_free && !$past(all_free));

  // ==========================================================================
  // Snoop against each buffer phase
  // ==========================================================================

  c_inv_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_wb_probe, WB_PENDING, SNP_INV));

  c_inv_sending :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_wb_probe, WB_SENDING, SNP_INV));

  c_inv_wait_ack :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_wb_probe, WB_WAIT_ACK, SNP_INV));

  c_down_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_wb_probe, WB_PENDING, SNP_DOWN));

  c_down_sending :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_wb_probe, WB_SENDING, SNP_DOWN));

  c_down_wait_ack :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_wb_probe, WB_WAIT_ACK, SNP_DOWN));

endmodule
