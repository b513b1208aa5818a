# ============================================================================
# constraint.sdc  Core clock and port delays
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# ASAP7 libraries are in picoseconds
set clk_period     2500

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

# Every port of a unit faces another unit or the core on the same clock, so
# the maximum delays split the cycle. 30 % of the period is left to the logic
# on the far side of each port.
set io_max_share   0.30
set io_max_delay   [expr {$clk_period * $io_max_share}]

# The fastest launch on the far side is a DFFHQNx1 at the fast corner (30 ps
# from clock to QN) with one inverter and a short wire behind it. The same
# value is used at the slow corner, where it is about half the real figure.
set in_min_delay   35

# The capturing flop on the far side needs its data held 25 ps after the
# edge, the DFFHQNx1 hold time at the slow corner for 20 to 40 ps edges. A
# negative minimum output delay is how a hold requirement past the edge is
# written.
set out_min_delay  -25

# The launching and capturing flops on the far side hang off the same clock
# tree as the unit's own, so the port delays are taken from the clock
# arrival at one of the unit's flops. That is the ideal edge before clock
# tree synthesis and the insertion delay of each corner after it. Taken from
# the ideal edge instead, every input would look short by the whole
# insertion delay and be padded with that much hold buffering.
set reset_port     [get_ports rst_ni]
set data_inputs    [delete_from_list [all_inputs -no_clocks] $reset_port]
set io_reference   [lindex [all_registers -clock_pins] 0]

set_input_delay  -reference_pin $io_reference -max $io_max_delay  $data_inputs
set_input_delay  -reference_pin $io_reference -min $in_min_delay  $data_inputs
set_output_delay -reference_pin $io_reference -max $io_max_delay  [all_outputs]
set_output_delay -reference_pin $io_reference -min $out_min_delay [all_outputs]

# The reset is released by the synchronizer flop of the core, so it takes
# the same launch figures as a data input.
set_input_delay  -reference_pin $io_reference -max $io_max_delay  $reset_port
set_input_delay  -reference_pin $io_reference -min $in_min_delay  $reset_port

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------

# Before placement the reset net is one unbuffered net to every flop, so its
# recovery and removal checks are cut and only data pins are timed. The
# synthesis timing run sets WD_PRE_PLACEMENT. The layout flow never sets it,
# so there the reset is timed after placement has buffered it.
if {[info exists ::env(WD_PRE_PLACEMENT)] && $::env(WD_PRE_PLACEMENT)} {
  set_false_path -from $reset_port -to [all_registers -async_pins]
}
