# prove is bounded: no line is valid in both caches in the first 22 cycles
# after reset. An unbounded run (abc pdr) did not decide within 20 minutes.
[tasks]
prove

[options]
mode bmc
depth 22

[engines]
abc bmc3

[script]
read_slang --top wd_mhu_formal wd_pkg.sv wd_mhu_pkg.sv wd_mhu_wb.sv wd_mhu_snoop.sv wd_mhu_mshr.sv wd_mhu_wrtrack.sv wd_mhu.sv wd_mhu_formal.sv
prep -top wd_mhu_formal

[files]
../../../rtl/common/wd_pkg.sv
../../../rtl/mhu/wd_mhu_pkg.sv
../../../rtl/mhu/wd_mhu_wb.sv
../../../rtl/mhu/wd_mhu_snoop.sv
../../../rtl/mhu/wd_mhu_mshr.sv
../../../rtl/mhu/wd_mhu_wrtrack.sv
../../../rtl/mhu/wd_mhu.sv
wd_mhu_formal.sv
