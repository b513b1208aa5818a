# ============================================================================
# exclusivity.sby  Cache exclusivity proof at reduced size
# ============================================================================
# The packages are read with the sizes in sizes.sed. Task prove is unbounded:
# k-induction over the helper invariants of the harness goes through at
# depth 2. Task reach covers a migration, both caches full and a snoop
# answered with data, so that the proof is not vacuous.

[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 2
reach: mode cover
reach: depth 20

[engines]
smtbmc boolector

[script]
exec -expect-return 0 -- sed -E -f sizes.sed wd_pkg.sv > wd_pkg_reduced.sv
exec -expect-return 0 -- sed -E -f sizes.sed wd_mhu_pkg.sv > wd_mhu_pkg_reduced.sv
read_slang --top wd_mhu_formal wd_pkg_reduced.sv wd_mhu_pkg_reduced.sv wd_mhu_wb.sv wd_mhu_snoop.sv wd_mhu_arb.sv wd_mhu_hold.sv wd_mhu_mshr.sv wd_mhu_wrtrack.sv wd_mhu.sv wd_mhu_formal.sv
prep -top wd_mhu_formal

[files]
../../../rtl/common/wd_pkg.sv
../../../rtl/mhu/wd_mhu_pkg.sv
../../../rtl/mhu/wd_mhu_wb.sv
../../../rtl/mhu/wd_mhu_snoop.sv
../../../rtl/mhu/wd_mhu_arb.sv
../../../rtl/mhu/wd_mhu_hold.sv
../../../rtl/mhu/wd_mhu_mshr.sv
../../../rtl/mhu/wd_mhu_wrtrack.sv
../../../rtl/mhu/wd_mhu.sv
wd_mhu_formal.sv
sizes.sed
