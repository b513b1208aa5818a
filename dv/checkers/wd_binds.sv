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
  bind wd_lq wd_lq_checker u_checker (.*);
  bind wd_sq wd_sq_checker u_checker (.*);
  bind wd_cb wd_cb_checker u_checker (.*);
  bind wd_sc wd_sc_checker u_checker (.*);
  bind wd_dc wd_dc_checker u_checker (.*);
  bind wd_dtlb wd_dtlb_checker u_checker (.*);
  bind wd_mhu wd_mhu_checker #(
    .STACK_CACHE (STACK_CACHE)
  ) u_checker (.*);

endmodule
