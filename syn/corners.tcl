source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# MACRO HOLD MARGIN
# The SDC's extra hold uncertainty at the macro clock pins is an allowance for what
# detailed routing takes, so hold is checked here with the clock's own uncertainty.
set macro_clocks [get_pins -of_objects [get_cells -hierarchical -filter "ref_name =~ fake*"] \
  -filter "name =~ *clk"]
if { [llength $macro_clocks] > 0 } {
  unset_clock_uncertainty -hold $macro_clocks
}

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# UNROUTED NETS
# A net counts as unrouted when it joins two or more pins and has no wire.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"

# CELLS
# Filler cells are left out of the count and the area, macros are counted apart.
set cells 0
set macros 0
set area 0.0
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
puts $report "cells $cells macros $macros"
puts $report [format "area_um2 %.1f" $area]

# CORNER SLACKS
# The scene functions return seconds, and the report gives picoseconds like the SDC.
foreach corner $::env(CORNERS) {
  set scene [get_scenes $corner]
  foreach {check min_max} {setup max hold min} {
    set worst [expr {[sta::worst_slack_scene $scene $min_max] * 1e12}]
    set total [expr {[sta::total_negative_slack_scene_cmd $scene $min_max] * 1e12}]
    puts $report [format "%s %s worst_ps %.1f total_ps %.1f" $corner $check $worst $total]
  }
}

close $report
