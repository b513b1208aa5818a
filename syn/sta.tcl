# ============================================================================
# sta.tcl  Timing of the synthesized netlist at WC and BC
# ============================================================================

set top      $::env(WD_TOP)
set netlist  $::env(WD_NETLIST)
set lib_dir  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set macros   {fakeram_256x64 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64}
set corners  {WC SS BC FF}

# Same library versions as the platform configuration
set groups   {AO 211120.lib.gz INVBUF 220122.lib.gz OA 211120.lib.gz
              SIMPLE 211120.lib.gz SEQ 220123.lib}

# ----------------------------------------------------------------------------
# Libraries and design
# ----------------------------------------------------------------------------

define_corners WC BC
foreach {corner process} $corners {
  foreach {group version} $groups {
    read_liberty -corner $corner \
      $lib_dir/asap7sc7p5t_${group}_RVT_${process}_nldm_${version}
  }
  foreach macro $macros {
    read_liberty -corner $corner $lib_dir/$macro.lib
  }
}

read_verilog $netlist
link_design $top
read_sdc $::env(WD_SDC)

# ----------------------------------------------------------------------------
# Path helpers
# ----------------------------------------------------------------------------

# Unit of a pin: first level of the hierarchy, or "port". Flattened names
# join levels with dots and kept modules with slashes.
proc unit_of {pin} {
  set name [string trimleft [get_full_name $pin] "\\"]
  set levels [split $name "/"]
  if {[llength $levels] < 2} {
    return port
  }
  set parts [split [lindex $levels 0] "."]
  if {[llength $parts] < 2 && [llength $levels] < 3} {
    return top
  }
  if {[string match g_* [lindex $parts 0]] && [llength $parts] > 1} {
    return [lindex $parts 1]
  }
  return [lindex $parts 0]
}

# Path pins from the launch onward, without the clock source ahead of a
# launching flop
proc launch_pins {path_end} {
  set pins [lreverse [[$path_end path] pins]]
  if {[get_full_name [lindex $pins 0]] eq "clk_i" && [llength $pins] > 2} {
    set pins [lrange $pins 1 end]
  }
  return $pins
}

# Logic depth: cells passed between the launching flop or port and the
# capture
proc depth_of {path_end} {
  set pins  [launch_pins $path_end]
  set depth 0
  foreach pin [lrange $pins 1 end] {
    if {![$pin is_top_level_port] && [$pin is_driver]} {
      incr depth
    }
  }
  if {![[lindex $pins 0] is_top_level_port]} {
    incr depth -1
  }
  return $depth
}

proc short_name {pin} {
  set name [string trimleft [get_full_name $pin] "\\"]
  if {[string length $name] > 70} {
    set name "...[string range $name end-66 end]"
  }
  return $name
}

proc path_line {path_end} {
  set pins  [launch_pins $path_end]
  set start [lindex $pins 0]
  set end   [lindex $pins end]
  format "%9.1f %3d  %-8s %-8s %s -> %s" \
    [expr {[$path_end slack] * 1e12}] [depth_of $path_end] [unit_of $start] [unit_of $end] \
    [short_name $start] [short_name $end]
}

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

puts "=== checks"
check_setup -verbose

foreach corner {WC BC} {
  puts "=== worst setup paths $corner"
  report_checks -path_delay max -corner $corner -group_path_count 3 \
    -endpoint_path_count 1 -fields {fanout cap slew} -digits 1
  puts "=== worst hold paths $corner"
  report_checks -path_delay min -corner $corner -group_path_count 3 \
    -endpoint_path_count 1 -digits 1
}

puts "=== summary $top"
foreach corner {WC BC} {
  set wns   [worst_slack -corner $corner -max]
  set tns   [total_negative_slack -corner $corner -max]
  set whs   [worst_slack -corner $corner -min]
  set ths   [total_negative_slack -corner $corner -min]
  puts [format "%s  setup WNS %.1f ps  TNS %.1f ps  hold WNS %.1f ps  TNS %.1f ps" \
    $corner $wns $tns $whs $ths]
}
puts [format "leaf instances %d" [sta::network_leaf_instance_count]]

puts "=== worst 20 setup paths WC (slack ps, depth, start unit, end unit)"
set ends [find_timing_paths -path_delay max -corner WC \
  -group_path_count 20 -endpoint_path_count 1 -sort_by_slack]
foreach path_end $ends {
  puts [path_line $path_end]
}

# Worst path into each unit, one line per unit
proc per_unit {delay corner} {
  set ends [find_timing_paths -path_delay $delay -corner $corner \
    -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
  set seen {}
  foreach path_end $ends {
    set unit [unit_of [lindex [launch_pins $path_end] end]]
    if {[lsearch -exact $seen $unit] < 0} {
      lappend seen $unit
      puts [path_line $path_end]
    }
  }
}

# Recovery and flush reach the outputs only through the result kill select
puts "=== recovery and flush to outputs WC (slack ps, depth, start unit, end unit)"
set kill_ports [get_ports -quiet {core_*_recover* core_*_flush*}]
if {[llength $kill_ports] > 0} {
  set ends [find_timing_paths -from $kill_ports -to [all_outputs] -path_delay max \
    -corner WC -group_path_count 10 -endpoint_path_count 1 -sort_by_slack]
  foreach path_end $ends {
    puts [path_line $path_end]
  }
} elseif {$top eq "wd_lsu"} {
  puts "=== FAILED: no recovery or flush port"
} else {
  puts "no recovery or flush port"
}

puts "=== worst setup path per end unit WC"
per_unit max WC
puts "=== worst hold path per end unit BC"
per_unit min BC
puts "=== end"
