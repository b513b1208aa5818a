// Test builds carry line, branch and cover-point counters, so the test and
// coverage targets share one build of each combination
--coverage-line
--coverage-user
// The coverage target reads the counters of rtl/ only, so the testbench,
// model and checkers carry none but their cover points
wd_coverage.vlt
wd_lsu_checker.sv
wd_rvt_checker.sv
wd_eau_checker.sv
wd_fed_checker.sv
wd_lq_checker.sv
wd_sq_checker.sv
wd_cb_checker.sv
wd_sc_checker.sv
wd_dc_checker.sv
wd_dtlb_checker.sv
wd_mhu_checker.sv
wd_cover_queue.sv
wd_cover_lsu.sv
wd_cover_regs.sv
wd_cover_rvt.sv
wd_cover_lq.sv
wd_cover_mshr.sv
wd_cover_wb.sv
wd_binds.sv
