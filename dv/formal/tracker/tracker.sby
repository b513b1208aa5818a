[tasks]
reduced
full

[options]
mode bmc
reduced: depth 9
full: depth 9

[engines]
abc bmc3

[script]
reduced: read_slang -G TRACK_ALL=0 --top wd_rvt_formal wd_pkg.sv wd_rvt_pkg.sv wd_rvt_chain.sv wd_rvt_slot.sv wd_rvt_lvt.sv wd_ckpt.sv wd_rvt.sv wd_rvt_formal.sv
full: read_slang -G TRACK_ALL=1 --top wd_rvt_formal wd_pkg.sv wd_rvt_pkg.sv wd_rvt_chain.sv wd_rvt_slot.sv wd_rvt_lvt.sv wd_ckpt.sv wd_rvt.sv wd_rvt_formal.sv
prep -top wd_rvt_formal

[files]
../../../rtl/common/wd_pkg.sv
../../../rtl/rvt/wd_rvt_pkg.sv
../../../rtl/rvt/wd_rvt_chain.sv
../../../rtl/rvt/wd_rvt_slot.sv
../../../rtl/rvt/wd_rvt_lvt.sv
../../../rtl/ckpt/wd_ckpt.sv
../../../rtl/rvt/wd_rvt.sv
wd_rvt_formal.sv
