# ============================================================================
# tracker.sby  Tracker soundness proof at reduced size
# ============================================================================
# Every task is bounded. The ci task runs the reduced build to depth 7, which
# is a reset cycle and six cycles of traffic. That covers a producer, a branch
# that checkpoints it, the producer's learn and a recovery to the branch, with
# the learn free to land in any of those cycles. It does not reach every state
# at this size, because version wrap, ROB tag reuse and two live checkpoints
# need longer runs, so the deeper tasks below are kept outside CI.
# Task pair gives two uops a group, so a chain inside a group is proved, with
# 4 ROB tags to reach depth 8 within ten minutes. Task pair_reach shows the
# chain is reached.

[tasks]
ci
pair
pair_reach
reduced
full

[options]
~pair_reach: mode bmc
pair_reach: mode cover
ci: depth 7
pair: depth 8
pair_reach: depth 6
reduced: depth 9
full: depth 9

[engines]
~pair_reach: abc bmc3
pair_reach: smtbmc boolector

[script]
ci: read_slang -G TRACK_ALL=0 --top wd_rvt_formal wd_pkg.sv wd_rvt_pkg.sv wd_rvt_chain.sv wd_rvt_slot.sv wd_rvt_lvt.sv wd_ckpt.sv wd_rvt.sv wd_rvt_formal.sv
pair: read_slang -G TRACK_ALL=0 -G SLOTS=2 -G TAG_W=2 --top wd_rvt_formal wd_pkg.sv wd_rvt_pkg.sv wd_rvt_chain.sv wd_rvt_slot.sv wd_rvt_lvt.sv wd_ckpt.sv wd_rvt.sv wd_rvt_formal.sv
pair_reach: read_slang -G TRACK_ALL=0 -G SLOTS=2 -G TAG_W=2 --top wd_rvt_formal wd_pkg.sv wd_rvt_pkg.sv wd_rvt_chain.sv wd_rvt_slot.sv wd_rvt_lvt.sv wd_ckpt.sv wd_rvt.sv wd_rvt_formal.sv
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
