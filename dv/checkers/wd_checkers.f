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
wd_binds.sv
