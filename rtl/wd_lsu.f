common/wd_pkg.sv
regs/wd_regs_map_pkg.sv
fed/wd_fed_pkg.sv
dc/wd_dc_pkg.sv
dtlb/wd_dtlb_pkg.sv
eau/wd_eau_pkg.sv
lq/wd_lq_pkg.sv
mhu/wd_mhu_pkg.sv
rvt/wd_rvt_pkg.sv
sc/wd_sc_pkg.sv
sq/wd_sq_pkg.sv
common/wd_ram_1p.sv
common/wd_ram_1r1w.sv
ckpt/wd_ckpt.sv
dc/wd_dc.sv
dc/wd_dc_amo.sv
dc/wd_dc_fill.sv
dc/wd_dc_shared.sv
dtlb/wd_dtlb.sv
dtlb/wd_dtlb_match.sv
eau/wd_eau.sv
eau/wd_eau_eiq.sv
eau/wd_eau_utlb.sv
fed/wd_fed.sv
lq/wd_lq.sv
lq/wd_lq_nc.sv
lq/wd_lq_order.sv
lq/wd_lq_pick.sv
lq/wd_lq_pipe.sv
lq/wd_lq_result.sv
lq/wd_lq_settle.sv
mhu/wd_mhu.sv
mhu/wd_mhu_arb.sv
mhu/wd_mhu_hold.sv
mhu/wd_mhu_mshr.sv
mhu/wd_mhu_snoop.sv
mhu/wd_mhu_wb.sv
mhu/wd_mhu_wrtrack.sv
regs/wd_regs.sv
rvt/wd_rvt.sv
rvt/wd_rvt_chain.sv
rvt/wd_rvt_lvt.sv
rvt/wd_rvt_slot.sv
sc/wd_sc.sv
sc/wd_sc_coh.sv
sc/wd_sc_data.sv
sc/wd_sc_fill.sv
sc/wd_sc_lookup.sv
sc/wd_sc_rd.sv
sc/wd_sc_tags.sv
sc/wd_sc_wr.sv
sq/wd_cb.sv
sq/wd_sq.sv
sq/wd_sq_atomic.sv
sq/wd_sq_complete.sv
sq/wd_sq_fwd.sv
sq/wd_sq_pipe.sv
top/wd_lsu.sv
