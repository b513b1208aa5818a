// ============================================================================
// wd_cover_mshr.sv  MSHR snoop, migration and occupancy cover points
// ============================================================================

module wd_cover_mshr
  import wd_pkg::*;
  import wd_mhu_pkg::*;
(
    input logic                           clk_i,
    input logic                           rst_ni,
    input mshr_entry_t [MSHR_ENTRIES-1:0] entry_q,
    input snoop_probe_t                   snoop_mshr_probe,
    input lookup_rsp_t                    coh_mshr_lookup_dc_rsp,
    input lookup_rsp_t                    coh_mshr_lookup_sc_rsp
);

  function automatic logic snooped(mshr_entry_t [MSHR_ENTRIES-1:0] entries, snoop_probe_t probe,
                                   mshr_phase_e phase, wd_l2_snp_op_e op);
    logic seen;
    seen = 1'b0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      seen |= probe.valid && (probe.op == op) && (entries[idx].phase == phase)
           && (entries[idx].line == probe.line);
    end
    return seen;
  endfunction

  function automatic logic probed(mshr_entry_t [MSHR_ENTRIES-1:0] entries, snoop_probe_t probe,
                                  mshr_phase_e phase);
    return snooped(entries, probe, phase, SNP_INV) || snooped(entries, probe, phase, SNP_DOWN);
  endfunction

  function automatic logic buffer_snooped(mshr_entry_t [MSHR_ENTRIES-1:0] entries,
                                          snoop_probe_t probe, wd_l2_snp_op_e op);
    logic seen;
    seen = 1'b0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      seen |= probe.valid && (probe.op == op) && (entries[idx].phase == MS_FILL)
           && !entries[idx].from_l2 && (entries[idx].line == probe.line);
    end
    return seen;
  endfunction

  logic all_busy;
  logic all_free;

  always_comb begin
    all_busy = 1'b1;
    all_free = 1'b1;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      all_busy &= entry_q[idx].phase != MS_FREE;
      all_free &= entry_q[idx].phase == MS_FREE;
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
  // Migration directions
  // ==========================================================================

  c_migrate_dc_to_sc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    coh_mshr_lookup_dc_rsp.valid && coh_mshr_lookup_dc_rsp.hit);

  c_migrate_sc_to_dc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    coh_mshr_lookup_sc_rsp.valid && coh_mshr_lookup_sc_rsp.hit);

  c_migrate_dirty :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    (coh_mshr_lookup_dc_rsp.valid && coh_mshr_lookup_dc_rsp.hit
     && coh_mshr_lookup_dc_rsp.state == MESI_M)
    || (coh_mshr_lookup_sc_rsp.valid && coh_mshr_lookup_sc_rsp.hit
        && coh_mshr_lookup_sc_rsp.state == MESI_M));

  // ==========================================================================
  // Snoop against each MSHR phase
  // ==========================================================================

  c_inv_lookup :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_mshr_probe, MS_LOOKUP, SNP_INV));

  c_inv_probe :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_mshr_probe, MS_PROBE, SNP_INV));

  c_inv_request :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_mshr_probe, MS_REQUEST, SNP_INV));

  c_inv_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_mshr_probe, MS_WAIT, SNP_INV));

  c_inv_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_mshr_probe, MS_FILL, SNP_INV));

  c_inv_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_mshr_probe, MS_HOLD, SNP_INV));

  c_inv_migration_buffer :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    buffer_snooped(entry_q, snoop_mshr_probe, SNP_INV));

  c_down_lookup :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_mshr_probe, MS_LOOKUP, SNP_DOWN));

  c_down_probe :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_mshr_probe, MS_PROBE, SNP_DOWN));

  c_down_request :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_mshr_probe, MS_REQUEST, SNP_DOWN));

  c_down_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_mshr_probe, MS_WAIT, SNP_DOWN));

  c_down_fill :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_mshr_probe, MS_FILL, SNP_DOWN));

  c_down_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    snooped(entry_q, snoop_mshr_probe, MS_HOLD, SNP_DOWN));

  c_down_migration_buffer :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    buffer_snooped(entry_q, snoop_mshr_probe, SNP_DOWN));

  // ==========================================================================
  // Phases a snoop never meets
  // ==========================================================================

  // The L2 sends no snoop for a line between its grant and the grant
  // acknowledgement, so a probe never finds its line receiving grant beats
  a_snoop_not_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !probed(entry_q, snoop_mshr_probe, MS_BEAT));

  // No snoop is taken while its line is on a fill port
  a_snoop_not_filling :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !probed(entry_q, snoop_mshr_probe, MS_FILLING));

endmodule
