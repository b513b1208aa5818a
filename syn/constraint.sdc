# ============================================================================
# constraint.sdc  Core clock, port budgets, loads and drives
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------

# ASAP7 libraries are in picoseconds and femtofarads
set clk_period     2500

create_clock -name clk_i -period $clk_period [get_ports clk_i]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

# Every net at a port has one boundary time, the time after the clock edge
# by which it has settled. The unit that drives the net must reach the port
# by then (an output delay of the period less the boundary time), and every
# unit that reads it starts from then (an input delay of the boundary time).
# The two shares of a path between units therefore add up to exactly one
# period, and a unit that passes a net from an input to an output gets the
# difference of the two boundary times. One table serves the block and
# every unit, because a unit port name belongs to one net of the block.
proc set_port_boundary {time port} {
  global clk_period io_reference
  if {[get_property $port direction] eq "input"} {
    set_input_delay -reference_pin $io_reference -max $time $port
  } else {
    set_output_delay -reference_pin $io_reference -max [expr {$clk_period - $time}] $port
  }
}

proc set_boundary {time patterns} {
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      if {[get_full_name $port] ni {clk_i rst_ni}} {
        set_port_boundary $time $port
      }
    }
  }
}

# Bits low to high of each named port
proc set_boundary_bits {time names low high} {
  foreach name $names {
    for {set bit $low} {$bit <= $high} {incr bit} {
      foreach port [get_ports -quiet "$name\[$bit\]"] {
        set_port_boundary $time $port
      }
    }
  }
}

# Bits low to high of every lane of a port array, lanes width bits apart
proc set_boundary_lanes {time names low high width lanes} {
  for {set lane 0} {$lane < $lanes} {incr lane} {
    set base [expr {$lane * $width}]
    set_boundary_bits $time $names [expr {$base + $low}] [expr {$base + $high}]
  }
}

# The launching and capturing flops on the far side hang off the same clock
# tree as the unit's own, so the port delays are taken from the clock
# arrival at one of the unit's flops. That is the ideal edge before clock
# tree synthesis and the insertion delay of each corner after it. Taken from
# the ideal edge instead, every input would look short by the whole
# insertion delay and be padded with that much hold buffering.
set reset_port     [get_ports rst_ni]
set data_inputs    [delete_from_list [all_inputs -no_clocks] $reset_port]
set io_reference   [lindex [all_registers -clock_pins] 0]

# ----------------------------------------------------------------------------
# Boundary times
# ----------------------------------------------------------------------------

# Nets between units settle by 800 ps unless listed below. Most flop-driven
# unit outputs reach their ports in 120 to 500 ps, and the deepest input cones
# (the load queue's ordering searches) need about 1,650 ps after the port.
set_boundary 800  {*}

# The core, page walker and L2 keep 30 % of the period on their side
set_boundary 750  {core_* l2_* ptw_*}
set_boundary 1750 {*_core_* *_l2_* *_ptw_*}

# Decode handshake, ready from the decode group of 750 ps, fire through the
# top's gate
set_boundary 1650 {lq_top_dec_ready_d sq_top_dec_ready_d}
set_boundary 1700 {core_rvt_dec_fire_d core_eau_dec_fire_d core_lq_dec_fire_d core_sq_dec_fire_d}

# Allocation and tails, computed from the decode group and merged in the top
set_boundary 1500 {lq_top_alloc_d sq_top_alloc_d}
set_boundary 1550 {alloc_rvt_alloc_d lq_top_tail_d sq_top_tail_d eau_top_fed_tail_d}
set_boundary 1600 {alloc_rvt_tails_d alloc_eau_tails_d alloc_lq_tails_d}

# Learn results, merged with the core's writeback in the top
set_boundary 1500 {lq_rvt_learn sq_rvt_learn}
set_boundary 1550 {all_rvt_learn}

# Kill, whose recovery and ROB tag fields are wired from the core's recovery
# port and whose tails come from the checkpoint row that the recovery reads
set_boundary_bits 950  {rvt_all_kill rvt_eau_kill rvt_lq_kill rvt_sq_kill} 20 29
set_boundary_bits 1300 {rvt_all_kill rvt_eau_kill rvt_lq_kill rvt_sq_kill} 0 19
set_boundary 1550 {rvt_lq_ckpt_tails_next rvt_sq_ckpt_tails_next}

# Store resolution, which the kill and the commit reach in the store queue.
# Its valid bit (62) follows the kill's tails through about 420 ps of the
# store queue and is read only by the early address unit, so it settles
# late. The address and byte mask (bits 0 to 47) settle early for the load
# queue's ordering search.
set_boundary      1300 {sq_all_resolve sq_lq_resolve sq_eau_resolve}
set_boundary_bits 1850 {sq_all_resolve sq_lq_resolve sq_eau_resolve} 62 62
set_boundary_bits 1050 {sq_all_resolve sq_lq_resolve sq_eau_resolve} 0 47

# Register fields, straight from flops, because the early address unit
# gates its commit-buffer probe with them
set_boundary 300  {regs_all_ctrl regs_rvt_ctrl regs_eau_ctrl}

# Commit-buffer probe, which passes through the store queue and back into
# the claim decision
set_boundary 600  {eau_cb_probe_d4}
set_boundary 1350 {cb_eau_probe_hit_d4}
set_boundary 1700 {eau_lq_claim_d4}

# Early data-cache load, which takes its index through the load queue in the
# same cycle
set_boundary 1350 {eau_lq_dc_req}
set_boundary 2050 {lq_dc_index_e2}

# E3 requests, formed from the DTLB response of the same cycle
set_boundary 1300 {lq_dc_req_e3 lq_sc_rd_req lq_sq_fwd_req_e3}
set_boundary 850  {sq_dtlb_req}

# The store-data wake passes the DTLB response's valid bit through the store
# queue (about 450 ps) and feeds the load queue's near search. The DTLB
# drives its store-pipe response from flops with about 500 ps to spare, so
# it settles early to leave the wake a window of 560 ps, and the load queue
# about 120 ps more than the wake took before placement.
set_boundary 480  {dtlb_sq_rsp}
set_boundary 1040 {sq_lq_data}

# Cache read responses, early for the load queue's ordering searches. The
# MHU's miss response passes the caches' miss requests through in the same
# cycle, and the caches pass it on to their responses.
set_boundary 300  {cache_mhu_miss sc_mhu_miss dc_mhu_miss}
set_boundary 1000 {mhu_cache_miss_rsp mhu_sc_miss_rsp mhu_dc_miss_rsp}
set_boundary 700  {sc_lq_rd_rsp}
set_boundary 1050 {dc_lq_rsp_e4}
set_boundary 1100 {dc_cb_wr_rsp sc_cb_wr_rsp}
set_boundary 1200 {lq_mhu_miss_idx}
set_boundary 180  {eau_sc_rd_kill}

# Miss acceptance and MSHR fields, which each cache passes through from the
# MHU's miss response. A window is kept 200 ps longer than the path where
# the reader allows, so that it still holds the input and output buffers
# that placement adds at both ports. The load queue's near search reads the
# read-response fields in the same cycle, so each of them gets only what the
# load queue leaves with at least 10 ps to spare. The MHU reads only the
# done and valid bits of the write responses.
set_boundary_bits 1110 {dc_lq_rsp_e4} 135 138
set_boundary_bits 1190 {dc_lq_rsp_e4} 139 139
set_boundary_bits 1170 {dc_lq_rsp_e4} 278 281
set_boundary_bits 1245 {dc_lq_rsp_e4} 282 282
set_boundary_bits 1080 {sc_lq_rd_rsp} 135 138
set_boundary_bits 1150 {sc_lq_rd_rsp} 139 139
set_boundary_bits 1125 {sc_lq_rd_rsp} 278 281
set_boundary_bits 1215 {sc_lq_rd_rsp} 282 282
set_boundary_bits 1300 {dc_cb_wr_rsp sc_cb_wr_rsp} 0 4

# Forwarding response, one lane of 152 bits for each load pipe. The valid
# and byte-valid fields feed the load queue's near search and leave the
# store queue's flops early, and the waited-for store index settles last.
set_boundary       1000 {sq_lq_fwd_rsp_e4}
set_boundary_lanes 600  {sq_lq_fwd_rsp_e4} 151 151 152 2
set_boundary_lanes 800  {sq_lq_fwd_rsp_e4} 135 150 152 2
set_boundary_lanes 1080 {sq_lq_fwd_rsp_e4} 0   5   152 2

# Coherence requests pass the L2 snoop through, and the data cache passes
# its request on to the commit buffer's write ready. The MHU reads the
# commit-buffer write with about 500 ps to spare, so the chain settles late
# to leave the snoop path through the MHU 680 ps. The stack cache only
# registers its request, so that one settles later.
set_boundary 1430 {mhu_dc_coh_req}
set_boundary 1600 {mhu_sc_coh_req}
set_boundary 1730 {dc_cb_wr_ready}
set_boundary 1780 {cb_mhu_dc_write}
set_boundary 850  {cb_mhu_sc_write}

# The data cache wires its fill completion from the fill request, and the
# MHU has about 800 ps to spare behind it. The stack cache's comes from its
# fill flops.
set_boundary 1150 {dc_mhu_fill_done}
set_boundary 900  {sc_mhu_fill_done}

# Stack-cache victim. Its valid bit (552) starts the MHU's longest path,
# through the invalidation and the hold logic into the owed snoop line, and
# the whole path between the two flops has about 18 ps to spare, so the
# bit gets the middle of that window.
set_boundary      400 {sc_mhu_victim}
set_boundary_bits 217 {sc_mhu_victim} 552 552

# MHU outputs formed late in its cycle
set_boundary 1450 {mhu_all_inval mhu_lq_inval mhu_sq_inval mhu_dc_inval}
set_boundary 1050 {mhu_all_wake mhu_lq_wake mhu_sq_wake}
set_boundary 1000 {mhu_lq_nc_ready}
set_boundary 1250 {mhu_sq_nc_ready}

# Non-cacheable response, passed through from the L2 response
set_boundary 1400 {mhu_all_nc_rsp mhu_lq_nc_rsp mhu_sq_nc_rsp}

# Store-queue outputs formed late in its cycle
set_boundary 1050 {sq_eau_to_cb}
set_boundary 1000 {sq_regs_buserr}
set_boundary 1650 {lq_core_start_req sq_core_start_req}

# The store completion feeds the MHU through the top's gate as well as the
# core
set_boundary 1500 {sq_core_st_done}
set_boundary 1550 {sq_mhu_atomic_done}

# The DTLB's sfence completion also reaches the early address unit
set_boundary 1750 {dtlb_eau_sfence_done}

# The reset is released by the synchronizer flop of the core
set_input_delay -reference_pin $io_reference -max 750 $reset_port

# ----------------------------------------------------------------------------
# Minimum delays
# ----------------------------------------------------------------------------

# The fastest launch on the far side is a DFFHQNx1 at the fast corner with
# one inverter behind it. Every input takes that figure as its earliest
# change, and every output is held until the same time after the edge
# (a negative minimum output delay), so the hold check of the driving unit
# covers the assumption of the reading unit.
set io_min_delay   35

set_input_delay  -reference_pin $io_reference -min $io_min_delay  $data_inputs
set_input_delay  -reference_pin $io_reference -min $io_min_delay  $reset_port
set_output_delay -reference_pin $io_reference -min -$io_min_delay [all_outputs]

# ----------------------------------------------------------------------------
# Loads and drives
# ----------------------------------------------------------------------------

# Every input is driven as by the platform's smallest buffer, the cell ABC
# assumes as the driver of every mapped net
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# Every output carries the load ABC maps for on the platform (3.898 fF),
# about seven BUFx2 inputs
set_load 3.898 [all_outputs]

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
