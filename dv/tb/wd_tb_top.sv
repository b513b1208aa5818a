// ============================================================================
// wd_tb_top.sv  Top-level testbench
// ============================================================================

module wd_tb_top;

  import wd_pkg::*;
  import wd_tb_pkg::*;

  parameter bit TRACK_ALL_GPRS = 1'b1;
  parameter bit STACK_CACHE    = 1'b1;
  parameter bit FED            = 1'b1;

  logic clk;

  initial clk = 1'b0;
  always #5ns clk = ~clk;

  wd_tb_if tb_if (.clk_i(clk));

  wd_lsu #(
    .TRACK_ALL_GPRS(TRACK_ALL_GPRS),
    .STACK_CACHE   (STACK_CACHE),
    .FED           (FED)
  ) u_lsu (
    .clk_i                  (clk),
    .rst_ni                 (tb_if.rst_ni),
    .core_lsu_dec_valid_d   (tb_if.core_lsu_dec_valid_d),
    .lsu_core_dec_ready_d   (tb_if.lsu_core_dec_ready_d),
    .core_lsu_dec_uop_d     (tb_if.core_lsu_dec_uop_d),
    .lsu_core_alloc_d       (tb_if.lsu_core_alloc_d),
    .lsu_core_elim_t2       (tb_if.lsu_core_elim_t2),
    .lsu_core_claim_d4      (tb_if.lsu_core_claim_d4),
    .core_lsu_ld_issue      (tb_if.core_lsu_ld_issue),
    .lsu_core_ld_issue_ready(tb_if.lsu_core_ld_issue_ready),
    .core_lsu_st_issue      (tb_if.core_lsu_st_issue),
    .lsu_core_st_issue_ready(tb_if.lsu_core_st_issue_ready),
    .lsu_core_result        (tb_if.lsu_core_result),
    .lsu_core_st_done       (tb_if.lsu_core_st_done),
    .core_lsu_wb            (tb_if.core_lsu_wb),
    .core_lsu_commit        (tb_if.core_lsu_commit),
    .core_lsu_recover       (tb_if.core_lsu_recover),
    .core_lsu_flush         (tb_if.core_lsu_flush),
    .lsu_core_replay        (tb_if.lsu_core_replay),
    .lsu_core_start_req     (tb_if.lsu_core_start_req),
    .core_lsu_start_grant   (tb_if.core_lsu_start_grant),
    .core_lsu_sys           (tb_if.core_lsu_sys),
    .core_lsu_sfence        (tb_if.core_lsu_sfence),
    .lsu_core_sfence_done   (tb_if.lsu_core_sfence_done),
    .core_lsu_reg_req       (tb_if.core_lsu_reg_req),
    .lsu_core_reg_rsp       (tb_if.lsu_core_reg_rsp),
    .lsu_core_buserr_irq    (tb_if.lsu_core_buserr_irq),
    .lsu_ptw_req            (tb_if.lsu_ptw_req),
    .ptw_lsu_req_ready      (tb_if.ptw_lsu_req_ready),
    .ptw_lsu_rsp            (tb_if.ptw_lsu_rsp),
    .lsu_l2_req             (tb_if.lsu_l2_req),
    .l2_lsu_req_ready       (tb_if.l2_lsu_req_ready),
    .l2_lsu_snp             (tb_if.l2_lsu_snp),
    .lsu_l2_snp_ready       (tb_if.lsu_l2_snp_ready),
    .lsu_l2_srsp            (tb_if.lsu_l2_srsp),
    .l2_lsu_srsp_ready      (tb_if.l2_lsu_srsp_ready),
    .l2_lsu_rsp             (tb_if.l2_lsu_rsp),
    .lsu_l2_rsp_ready       (tb_if.lsu_l2_rsp_ready),
    .lsu_l2_ack             (tb_if.lsu_l2_ack),
    .l2_lsu_ack_ready       (tb_if.l2_lsu_ack_ready)
  );

  wd_tb_system tests;

  initial begin
    string       name;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", name)) name = "programs";
    // Seeds the test process, from which every testbench object draws
    if ($value$plusargs("SEED=%d", seed)) process::self().srandom(seed);
    tests = new(tb_if, TRACK_ALL_GPRS, STACK_CACHE, FED);
    tests.run(name);
    $finish;
  end

endmodule
