// ============================================================================
// wd_rvt_tb.sv  Tracker and checkpoint unit testbench top
// ============================================================================

module wd_rvt_tb;

  import wd_pkg::*;
  import wd_rvt_env_pkg::*;

  parameter bit TRACK_ALL = 1'b1;
  parameter int SEED = 1;

  // A failed assertion or the global watchdog ends the run through the
  // final block instead of aborting, so that the test it stopped still
  // prints a failing verdict
  import "DPI-C" function void wd_rvt_stop_fatal(bit fatal);

  wd_rvt_tb_if tb_if ();
  wd_rvt_env   env;
  bit          completed;
  bit          watchdog_fired;

  initial tb_if.clk = 1'b0;
  always #5 tb_if.clk = ~tb_if.clk;

  wd_rvt #(
      .TRACK_ALL_GPRS(TRACK_ALL)
  ) u_dut (
      .clk_i              (tb_if.clk),
      .rst_ni             (tb_if.rst_n),
      .core_rvt_dec_fire_d(tb_if.dec_fire),
      .core_rvt_dec_uop_d (tb_if.dec_uop),
      .alloc_rvt_alloc_d  (tb_if.dec_alloc),
      .alloc_rvt_tails_d  (tb_if.dec_tails),
      .all_rvt_learn      (tb_if.learn),
      .core_rvt_commit    (tb_if.commit),
      .core_rvt_recover   (tb_if.recover),
      .core_rvt_flush     (tb_if.flush),
      .regs_rvt_ctrl      (tb_if.ctrl),
      .rvt_all_kill       (tb_if.kill),
      .rvt_core_elim_t2   (tb_if.elim),
      .rvt_eau_mem_t2     (tb_if.mem),
      .rvt_regs_evt       (tb_if.evt)
  );

  bind wd_rvt wd_rvt_checker #(
      .TRACK_ALL_GPRS(TRACK_ALL_GPRS),
      .NUM_CKPT      (NUM_CKPT)
  ) u_checker (.*);

  assign tb_if.lvt_entry = u_dut.lvt_rvt_entry;
  assign tb_if.lvt_ver   = u_dut.lvt_rvt_ver;

  initial begin
    string name;
    int    seed;
    wd_rvt_stop_fatal(1'b0);
    seed = SEED;
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    env = new(tb_if, TRACK_ALL);
    if (!$value$plusargs("TEST=%s", name)) name = "all";
    env.run_tests(name);
    completed = 1'b1;
    wd_rvt_stop_fatal(1'b1);
    $display("SUMMARY %0d errors", env.errors);
    if (env.errors != 0) $fatal(1, "unit testbench failed");
    $finish;
  end

  // How often the checker's shadow could judge a KNOWN register
  int shadow_compares = 0;

  always @(posedge tb_if.clk) begin
    for (int r = 1; r < NUM_GPRS; r++) begin
      if ((u_dut.lvt_rvt_entry[r].state == RS_KNOWN) &&
          (u_dut.u_checker.shadow_q[r].state == 2'd2)) begin
        shadow_compares++;
      end
    end
  end

  final $display("checker soundness comparisons: %0d", shadow_compares);

  // Verdict of a run stopped inside a test
  final begin
    if (!completed) begin
      string name  = "startup";
      string cause = "a failed assertion";
      int    cycle = 0;
      if (env != null && env.running != "") begin
        name  = env.running;
        cycle = env.cycle;
      end
      if (watchdog_fired) cause = "the global watchdog";
      $display("TEST %s FAIL stopped in cycle %0d by %s", name, cycle, cause);
      wd_rvt_stop_fatal(1'b1);
      $fatal(1, "unit testbench stopped");
    end
  end

  // Global limit on top of the per-test cycle watchdog
  initial begin
    #(10 * 20000 * 40);
    $display("ERROR global watchdog");
    watchdog_fired = 1'b1;
    $fatal(1, "watchdog");
  end

endmodule
