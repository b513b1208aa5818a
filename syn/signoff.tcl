# ============================================================================
# signoff.tcl  Routed timing at WC and BC, and open nets
# ============================================================================

set top      $::env(WD_TOP)
set results  $::env(WD_RESULTS)
set lib_dir  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set macros   {fakeram_256x64 fakeram7_64x256 fakeregfile_128x64 fakeregfile_64x64}
set corners  {WC SS BC FF}

# Same library versions as the platform configuration
set groups   {AO 211120.lib.gz INVBUF 220122.lib.gz OA 211120.lib.gz
              SIMPLE 211120.lib.gz SEQ 220123.lib}

# ----------------------------------------------------------------------------
# Libraries, layout and parasitics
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

read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# ----------------------------------------------------------------------------
# Open nets
# ----------------------------------------------------------------------------

# A signal net with two or more connections and no routed wire is open
set open_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set terms [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terms >= 2 && [$net getWire] eq "NULL"} {
    incr open_nets
    puts "open net [$net getName]"
  }
}

# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------

foreach corner {WC BC} {
  puts "=== worst setup path $corner"
  report_checks -path_delay max -corner $corner -digits 1
  puts "=== worst hold path $corner"
  report_checks -path_delay min -corner $corner -digits 1
}

# ----------------------------------------------------------------------------
# Cells and area
# ----------------------------------------------------------------------------

# Fill and tap cells are left out of the count and the area
set block    [ord::get_db_block]
set dbu      [$block getDbUnitsPerMicron]
set cells    0
set area     0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core      [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------

puts "=== signoff $top"
foreach corner {WC BC} {
  puts [format "%s setup %.1f ps hold %.1f ps" $corner \
    [worst_slack -corner $corner -max] [worst_slack -corner $corner -min]]
}
puts "open nets $open_nets"
puts "cells $cells"
puts [format "area %.1f um2" $area]
puts [format "utilization %.1f %%" [expr {100.0 * $area / $core_area}]]
puts "=== end"
