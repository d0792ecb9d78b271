# =============================================================================
# final_figures.tcl : per-corner slack and routing figures of a run
# =============================================================================

# Sourced after the final report. Writes 6_figures.txt in the run's report
# folder, one figure a line, read by syn/pnr/figures.py.
set figures [file join $::env(REPORTS_DIR) 6_figures.txt]
set channel [open $figures w]

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------
# Fill, tap and decap cells are counted apart and add no area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set physical 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"
      || [string match "TAPCELL*" [$master getName]]
      || [string match "DECAP*" [$master getName]]} {
    incr physical
  } else {
    incr cells
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  }
}
puts $channel "cells $cells"
puts $channel "physical_cells $physical"
puts $channel [format "area_um2 %.3f" $area]

# -----------------------------------------------------------------------------
# Slack per corner
# -----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  puts $channel [format "setup_slack_ps %s %.2f" $corner [worst_slack -corner $corner -max]]
  puts $channel [format "hold_slack_ps %s %.2f" $corner [worst_slack -corner $corner -min]]
}

# -----------------------------------------------------------------------------
# Unrouted nets
# -----------------------------------------------------------------------------
# A signal or clock net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts $channel "unrouted_nets $unrouted"

close $channel
puts "figures written to $figures"
