# =============================================================================
# synth.tcl : gatesyn synthesis on ASAP7 at the slow corner
# =============================================================================
#
# gatesyn tools/synth.tcl BUILD TRACKER_EN FILELIST OUTDIR REPORT THREADS SDC..
# The tool's version line comes in GATESYN_VERSION, because a script here
# cannot run other programs. For a layout run of one unit, SYNTH_TOP names
# the unit (TRACKER_EN is then not given), SYNTH_PARAMS its parameters as
# NAME=VALUE words, and SYNTH_STAGES the folder of the inner stages that
# guide the equivalence check. The scheduler's build
# takes the same route, with SYNTH_TOP=crn_sched and - as its TRACKER_EN.

lassign $argv build tracker_en filelist outdir report threads
set sdc_files [lrange $argv 6 end]
set top       crn_rfm_engine
set params    [list -parameter TRACKER_EN=$tracker_en]
if {[info exists ::env(SYNTH_TOP)] && $::env(SYNTH_TOP) ne ""} {
  set top    $::env(SYNTH_TOP)
  set params {}
  if {[info exists ::env(SYNTH_PARAMS)]} {
    foreach param $::env(SYNTH_PARAMS) {
      lappend params -parameter $param
    }
  }
}
set stage_args {}
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  set stage_args [list -stages $::env(SYNTH_STAGES)]
}

# -----------------------------------------------------------------------------
# Libraries: ASAP7 RVT, slow corner (SS), as the platform lists them
# -----------------------------------------------------------------------------
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set libs {}
foreach name {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  set path $lib_dir/$name
  if {![file exists $path]} {
    error "Liberty file $path not found"
  }
  lappend libs $path
}

# Register-file macro behind the RAM wrapper, read last
set macro $lib_dir/fakeregfile_32x46.lib
if {![file exists $macro]} {
  error "Liberty file $macro not found"
}
lappend libs $macro

# The platform's own list of cells kept out of synthesis
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} $libs

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
set files {}
set channel [open $filelist]
foreach line [split [read $channel] "\n"] {
  set line [string trim [regsub {(//|#).*} $line ""]]
  if {$line ne ""} {
    lappend files $line
  }
}
close $channel

read_rtl -top $top {*}$params $files
set_reset_inputs rst_n
set_design_rules -same_polarity
set_thread_count $threads

foreach sdc $sdc_files {
  read_sdc $sdc
}

# -----------------------------------------------------------------------------
# Build and report
# -----------------------------------------------------------------------------
synthesize {*}$stage_args

file mkdir $outdir
write_netlist $outdir/netlist.v
report_results             > $outdir/results.txt
report_estimate -path_count 4 > $outdir/estimate.txt
report_checks -path_count 20 -format end > $outdir/endpoints.txt
report_checks              > $outdir/worst_path.txt
report_cell_usage          > $outdir/cells.txt

proc read_text {path} {
  set channel [open $path]
  set text [read $channel]
  close $channel
  return $text
}

# Layout estimate: the worst slack over the paths of report_estimate
set estimate_slack ""
foreach {match value} [regexp -all -inline {slack (-?[0-9.]+)} [read_text $outdir/estimate.txt]] {
  if {$estimate_slack eq "" || $value < $estimate_slack} {
    set estimate_slack $value
  }
}
if {$estimate_slack eq ""} {
  error "report_estimate gave no slack"
}

set results [read_text $outdir/results.txt]
foreach key {cells registers area} {
  if {![regexp -line "^$key (\[0-9.\]+)" $results match value]} {
    error "report_results gave no $key"
  }
  set figure($key) $value
}
set ideal_slack [worst_slack -max]

set status [expr {$estimate_slack >= 0 ? "met" : "VIOLATED"}]

set channel [open $report w]
puts $channel "Synthesis report, build $build"
puts $channel ""
puts $channel [format "%-34s %s" "top"            "$top [join $params]"]
puts $channel [format "%-34s %s" "tool"           $::env(GATESYN_VERSION)]
puts $channel [format "%-34s %s" "library"        "ASAP7 7.5-track RVT, SS corner, NLDM; fakeregfile_32x46"]
puts $channel [format "%-34s %s" "constraints"    [join $sdc_files " "]]
puts $channel [format "%-34s %s" "clock"          "clk, 2083 ps (480 MHz)"]
puts $channel [format "%-34s %.1f ps (%s)" "worst setup slack" $estimate_slack $status]
puts $channel [format "%-34s %.1f ps" "ideal-clock slack before repair" $ideal_slack]
puts $channel [format "%-34s %s" "cells"          $figure(cells)]
puts $channel [format "%-34s %s" "registers"      $figure(registers)]
puts $channel [format "%-34s %s um2" "area"       $figure(area)]
puts $channel ""
puts $channel "The worst setup slack is gatesyn's estimate of the layout (wires, clock"
puts $channel "tree, port buffers), the worst path of report_estimate. The ideal-clock"
puts $channel "slack times the netlist as written, with fan-out wires and no buffering"
puts $channel "of large nets. Hold is not timed before layout."
puts $channel ""
puts $channel "Worst endpoints, ideal clock:"
puts $channel [read_text $outdir/endpoints.txt]
puts $channel "Layout estimate:"
puts $channel [read_text $outdir/estimate.txt]
close $channel
