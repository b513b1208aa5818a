// ============================================================================
// wd_gate_tb.sv  Reset check of the synthesized netlist
// ============================================================================

module wd_gate_tb;
  timeunit 1ns;
  timeprecision 1ps;

  import wd_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned IdleCycles  = 16;

  logic clk_i;
  logic rst_ni;

  // Inputs, all idle
  logic                               core_lsu_dec_valid_d;
  wd_dec_uop_t  [DEC_WIDTH-1:0]       core_lsu_dec_uop_d;
  wd_ld_issue_t [NUM_LD_PIPES-1:0]    core_lsu_ld_issue;
  wd_st_issue_t                       core_lsu_st_issue;
  wd_learn_t    [NUM_WB_PORTS-1:0]    core_lsu_wb;
  wd_commit_t                         core_lsu_commit;
  wd_recover_t                        core_lsu_recover;
  wd_flush_t                          core_lsu_flush;
  logic                               core_lsu_start_grant;
  wd_sys_t                            core_lsu_sys;
  wd_sfence_t                         core_lsu_sfence;
  wd_reg_req_t                        core_lsu_reg_req;
  logic                               ptw_lsu_req_ready;
  wd_ptw_rsp_t                        ptw_lsu_rsp;
  logic                               l2_lsu_req_ready;
  wd_l2_snp_t                         l2_lsu_snp;
  logic                               l2_lsu_srsp_ready;
  wd_l2_rsp_t                         l2_lsu_rsp;
  logic                               l2_lsu_ack_ready;

  // Outputs
  logic                               lsu_core_dec_ready_d;
  wd_alloc_t    [DEC_WIDTH-1:0]       lsu_core_alloc_d;
  wd_elim_t     [DEC_WIDTH-1:0]       lsu_core_elim_t2;
  wd_claim_t    [DEC_WIDTH-1:0]       lsu_core_claim_d4;
  logic         [NUM_LD_PIPES-1:0]    lsu_core_ld_issue_ready;
  logic                               lsu_core_st_issue_ready;
  wd_result_t   [NUM_RESULTS-1:0]     lsu_core_result;
  wd_st_done_t                        lsu_core_st_done;
  wd_replay_t                         lsu_core_replay;
  wd_start_req_t                      lsu_core_start_req;
  logic                               lsu_core_sfence_done;
  wd_reg_rsp_t                        lsu_core_reg_rsp;
  logic                               lsu_core_buserr_irq;
  wd_ptw_req_t                        lsu_ptw_req;
  wd_l2_req_t                         lsu_l2_req;
  logic                               lsu_l2_snp_ready;
  wd_l2_srsp_t                        lsu_l2_srsp;
  logic                               lsu_l2_rsp_ready;
  wd_l2_ack_t                         lsu_l2_ack;

  wd_lsu u_dut (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .core_lsu_dec_valid_d   (core_lsu_dec_valid_d),
    .lsu_core_dec_ready_d   (lsu_core_dec_ready_d),
    .core_lsu_dec_uop_d     (core_lsu_dec_uop_d),
    .lsu_core_alloc_d       (lsu_core_alloc_d),
    .lsu_core_elim_t2       (lsu_core_elim_t2),
    .lsu_core_claim_d4      (lsu_core_claim_d4),
    .core_lsu_ld_issue      (core_lsu_ld_issue),
    .lsu_core_ld_issue_ready(lsu_core_ld_issue_ready),
    .core_lsu_st_issue      (core_lsu_st_issue),
    .lsu_core_st_issue_ready(lsu_core_st_issue_ready),
    .lsu_core_result        (lsu_core_result),
    .lsu_core_st_done       (lsu_core_st_done),
    .core_lsu_wb            (core_lsu_wb),
    .core_lsu_commit        (core_lsu_commit),
    .core_lsu_recover       (core_lsu_recover),
    .core_lsu_flush         (core_lsu_flush),
    .lsu_core_replay        (lsu_core_replay),
    .lsu_core_start_req     (lsu_core_start_req),
    .core_lsu_start_grant   (core_lsu_start_grant),
    .core_lsu_sys           (core_lsu_sys),
    .core_lsu_sfence        (core_lsu_sfence),
    .lsu_core_sfence_done   (lsu_core_sfence_done),
    .core_lsu_reg_req       (core_lsu_reg_req),
    .lsu_core_reg_rsp       (lsu_core_reg_rsp),
    .lsu_core_buserr_irq    (lsu_core_buserr_irq),
    .lsu_ptw_req            (lsu_ptw_req),
    .ptw_lsu_req_ready      (ptw_lsu_req_ready),
    .ptw_lsu_rsp            (ptw_lsu_rsp),
    .lsu_l2_req             (lsu_l2_req),
    .l2_lsu_req_ready       (l2_lsu_req_ready),
    .l2_lsu_snp             (l2_lsu_snp),
    .lsu_l2_snp_ready       (lsu_l2_snp_ready),
    .lsu_l2_srsp            (lsu_l2_srsp),
    .l2_lsu_srsp_ready      (l2_lsu_srsp_ready),
    .l2_lsu_rsp             (l2_lsu_rsp),
    .lsu_l2_rsp_ready       (lsu_l2_rsp_ready),
    .lsu_l2_ack             (lsu_l2_ack),
    .l2_lsu_ack_ready       (l2_lsu_ack_ready)
  );

  // ==========================================================================
  // Control outputs
  // ==========================================================================

  // Valid, ready, done and interrupt bits
  localparam int unsigned NumReady   = 2 + NUM_LD_PIPES + 2;
  localparam int unsigned NumSlot    = 5;
  localparam int unsigned NumOther   = 10;
  localparam int unsigned NumControl = NumReady + NumSlot * DEC_WIDTH
                                       + NUM_RESULTS + NumOther;

  logic [NumReady-1:0]            ready;
  logic [NumSlot*DEC_WIDTH-1:0]   slot_control;
  logic [NUM_RESULTS-1:0]         result_valid;
  logic [NumOther-1:0]            other_control;
  logic [NumControl-1:0]          control;

  always_comb begin
    ready = {lsu_core_dec_ready_d, lsu_core_ld_issue_ready,
             lsu_core_st_issue_ready, lsu_l2_snp_ready, lsu_l2_rsp_ready};
    for (int slot = 0; slot < DEC_WIDTH; slot++) begin
      slot_control[slot*NumSlot+:NumSlot] = {
        lsu_core_alloc_d[slot].ld_valid,
        lsu_core_alloc_d[slot].st_valid,
        lsu_core_elim_t2[slot].valid,
        lsu_core_claim_d4[slot].valid,
        lsu_core_claim_d4[slot].claimed
      };
    end
    for (int port = 0; port < NUM_RESULTS; port++) begin
      result_valid[port] = lsu_core_result[port].valid;
    end
    other_control = {lsu_core_st_done.valid, lsu_core_replay.valid,
                     lsu_core_start_req.valid, lsu_core_sfence_done,
                     lsu_core_reg_rsp.valid, lsu_core_buserr_irq,
                     lsu_ptw_req.valid, lsu_l2_req.valid, lsu_l2_srsp.valid,
                     lsu_l2_ack.valid};
    control = {ready, slot_control, result_valid, other_control};
  end

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================

  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  int unsigned errors = 0;

  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(control)) begin
      errors++;
      $display("gate: %s cycle %0d control outputs unknown: %b", phase, cycle,
               control);
    end
  endtask

  initial begin
    rst_ni               = 1'b0;
    core_lsu_dec_valid_d = 1'b0;
    core_lsu_dec_uop_d   = '0;
    core_lsu_ld_issue    = '0;
    core_lsu_st_issue    = '0;
    core_lsu_wb          = '0;
    core_lsu_commit      = '0;
    core_lsu_recover     = '0;
    core_lsu_flush       = '0;
    core_lsu_start_grant = 1'b0;
    core_lsu_sys         = '0;
    core_lsu_sfence      = '0;
    core_lsu_reg_req     = '0;
    ptw_lsu_req_ready    = 1'b1;
    ptw_lsu_rsp          = '0;
    l2_lsu_req_ready     = 1'b1;
    l2_lsu_snp           = '0;
    l2_lsu_srsp_ready    = 1'b1;
    l2_lsu_rsp           = '0;
    l2_lsu_ack_ready     = 1'b1;

    // Reset asserted from time zero, flops start at X
    repeat (ResetCycles) @(negedge clk_i);
    check_known("reset", ResetCycles);
    if (ready !== '0) begin
      errors++;
      $display("gate: ready outputs high in reset: %b", ready);
    end

    // Release away from the clock edge, then idle
    rst_ni = 1'b1;
    for (int unsigned cycle = 1; cycle <= IdleCycles; cycle++) begin
      @(negedge clk_i);
      check_known("idle", cycle);
    end

    if (errors == 0) begin
      $display("gate: PASS, %0d control outputs known through reset and %0d idle cycles",
               NumControl, IdleCycles);
    end else begin
      $display("gate: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
