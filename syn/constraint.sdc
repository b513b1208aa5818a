# ============================================================================
# constraint.sdc  Core clock and port delays
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# ASAP7 libraries are in picoseconds
set clk_period    2500
set io_max_share  0.30

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------

set io_max_delay  [expr {$clk_period * $io_max_share}]
set io_min_delay  0

set reset_port    [get_ports rst_ni]
set data_inputs   [delete_from_list [all_inputs -no_clocks] $reset_port]

set_input_delay  -clock clk_i -max $io_max_delay $data_inputs
set_input_delay  -clock clk_i -min $io_min_delay $data_inputs
set_input_delay  -clock clk_i -max $io_max_delay $reset_port
set_input_delay  -clock clk_i -min $io_min_delay $reset_port
set_output_delay -clock clk_i -max $io_max_delay [all_outputs]
set_output_delay -clock clk_i -min $io_min_delay [all_outputs]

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
