// ============================================================================
// wd_binds.sv  Binds every checker into the design
// ============================================================================

module wd_binds;

  bind wd_lsu wd_lsu_checker #(
    .STACK_CACHE (STACK_CACHE)
  ) u_checker (.*);
  bind wd_rvt wd_rvt_checker #(
    .TRACK_ALL_GPRS (TRACK_ALL_GPRS),
    .NUM_CKPT       (NUM_CKPT)
  ) u_checker (.*);
  bind wd_eau wd_eau_checker #(
    .FED         (FED),
    .STACK_CACHE (STACK_CACHE)
  ) u_checker (.*);
  bind wd_fed wd_fed_checker u_checker (.*);
  // the result kill and the raw results are found in the result block
  bind wd_lq wd_lq_checker #(
    .ENTRIES (ENTRIES)
  ) u_checker (
    .*,
    .result_raw  (u_result.result_raw),
    .result_kill (u_result.result_kill)
  );
  // the completion stage, its kill and the fence flag are found in the
  // completion block
  bind wd_sq wd_sq_checker #(
    .ENTRIES (ENTRIES)
  ) u_checker (
    .*,
    .cmpl_stage2_q  (u_complete.cmpl_stage2_q),
    .cmpl_keep      (u_complete.cmpl_keep),
    .atom_done_drop (u_complete.atom_done_drop),
    .fence_done_q   (u_complete.fence_done_q)
  );
  bind wd_cb wd_cb_checker #(
    .CB_DEPTH (CB_DEPTH)
  ) u_checker (.*);
  bind wd_sc wd_sc_checker #(
    .SETS (SETS)
  ) u_checker (.*);
  bind wd_dc wd_dc_checker #(
    .WAYS (WAYS)
  ) u_checker (.*);
  bind wd_dtlb wd_dtlb_checker u_checker (.*);
  bind wd_mhu wd_mhu_checker #(
    .STACK_CACHE (STACK_CACHE)
  ) u_checker (.*);

  // --------------------------------------------------------------------------
  // Cover points of the test plan
  // --------------------------------------------------------------------------

  bind wd_lsu wd_cover_lsu u_cover (.*);
  bind wd_regs wd_cover_regs u_cover (.*);
  bind wd_rvt wd_cover_rvt u_cover (.*);
  bind wd_lq_order wd_cover_lq #(
    .ENTRIES (ENTRIES)
  ) u_cover (.*);
  bind wd_mhu_mshr wd_cover_mshr u_cover (.*);
  bind wd_mhu_wb wd_cover_wb u_cover (.*);

  bind wd_lq wd_cover_queue #(
    .QUEUE ("LQ")
  ) u_cover_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .full   (occupancy == lq_ptr_t'(ENTRIES)),
    .empty  (occupancy == '0)
  );
  bind wd_sq wd_cover_queue #(
    .QUEUE ("SQ")
  ) u_cover_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .full   (occupancy == (SQ_IDX_W + 1)'(ENTRIES)),
    .empty  (occupancy == '0)
  );
  bind wd_fed wd_cover_queue #(
    .QUEUE ("FED")
  ) u_cover_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .full   (occupancy == fed_ptr_t'(FED_ENTRIES)),
    .empty  (occupancy == '0)
  );
  bind wd_eau_eiq wd_cover_queue #(
    .QUEUE ("EIQ")
  ) u_cover_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .full   (&valid_q),
    .empty  (valid_q == '0)
  );
  bind wd_cb wd_cover_queue #(
    .QUEUE ("CB")
  ) u_cover_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .full   (&live),
    .empty  (cb_sq_empty)
  );

endmodule
