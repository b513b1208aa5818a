// ============================================================================
// wd_gate_regs_tb.sv  Reset check of the synthesized register block
// ============================================================================

module wd_gate_regs_tb;
  timeunit 1ns;
  timeprecision 1ps;

  import wd_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned IdleCycles  = 16;

  logic        clk_i;
  logic        rst_ni;
  wd_reg_req_t core_regs_req;
  wd_reg_rsp_t regs_core_rsp;
  wd_evt_rvt_t rvt_regs_evt;
  wd_evt_eau_t eau_regs_evt;
  wd_buserr_t  sq_regs_buserr;
  wd_ctrl_t    regs_all_ctrl;
  logic        regs_core_buserr_irq;

  wd_regs u_dut (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .core_regs_req       (core_regs_req),
    .regs_core_rsp       (regs_core_rsp),
    .rvt_regs_evt        (rvt_regs_evt),
    .eau_regs_evt        (eau_regs_evt),
    .sq_regs_buserr      (sq_regs_buserr),
    .regs_all_ctrl       (regs_all_ctrl),
    .regs_core_buserr_irq(regs_core_buserr_irq)
  );

  logic [3:0] control;
  assign control = {regs_core_rsp.valid, regs_all_ctrl, regs_core_buserr_irq};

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
    rst_ni         = 1'b0;
    core_regs_req  = '0;
    rvt_regs_evt   = '0;
    eau_regs_evt   = '0;
    sq_regs_buserr = '0;

    // Reset asserted from time zero, flops start at X
    repeat (ResetCycles) @(negedge clk_i);
    check_known("reset", ResetCycles);

    // Release away from the clock edge, then idle
    rst_ni = 1'b1;
    for (int unsigned cycle = 1; cycle <= IdleCycles; cycle++) begin
      @(negedge clk_i);
      check_known("idle", cycle);
    end

    if (errors == 0) begin
      $display("gate: PASS, %0d control outputs known through reset and %0d idle cycles",
               $bits(control), IdleCycles);
    end else begin
      $display("gate: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
