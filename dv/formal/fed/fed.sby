[tasks]
short
deep

[options]
mode bmc
short: depth 8
deep: depth 14

[engines]
abc bmc3

[script]
read_slang --top wd_fed_formal wd_pkg.sv wd_fed_pkg.sv wd_fed.sv wd_fed_formal.sv
prep -top wd_fed_formal

[files]
../../../rtl/common/wd_pkg.sv
../../../rtl/fed/wd_fed_pkg.sv
../../../rtl/fed/wd_fed.sv
wd_fed_formal.sv
