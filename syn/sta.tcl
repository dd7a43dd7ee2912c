# Timing of a synthesized (KM_ODB) or routed (KM_ODB with KM_SPEF) netlist at the slow (WC) and fast
# (BC) corners: setup, hold, recovery and removal; writes a summary to KM_REPORT and exits 1 when a
# sign-off gate fails (KM_DRC: the router's violation count, for a routed netlist).
define_corners WC BC
foreach lib $::env(KM_WC_LIBS) { read_liberty -corner WC $lib }
foreach lib $::env(KM_BC_LIBS) { read_liberty -corner BC $lib }
read_db $::env(KM_ODB)
read_sdc $::env(KM_SDC)
set routed [expr {[info exists ::env(KM_SPEF)] && $::env(KM_SPEF) ne ""}]
if {$routed} {
  foreach corner {WC BC} { read_spef -corner $corner $::env(KM_SPEF) }
  set_propagated_clock [all_clocks]
}

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set std_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {![$master isFiller] && [$master getType] ne "CORE_WELLTAP"} {
    incr cells
    set std_area [expr {$std_area + $area}]
  }
}

if {!$routed} {
  # Synthesis leaves high-fanout nets (the resets above all) unbuffered; buffer them as the layout
  # flow would, without wires, so that recovery and removal see a real tree. Counted above.
  source $::env(FLOW_HOME)/platforms/asap7/setRC.tcl
  set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
  repair_design -pre_placement
}

set out [open $::env(KM_REPORT) w]
puts $out "design $::env(KM_DESIGN): [expr {$routed ? "routed, extracted parasitics, propagated clocks" :
  "synthesized, high-fanout nets buffered and hold repaired before placement, no wires, ideal clocks"}]"
puts $out [format "cells %d (standard, no fill or taps), macros %d" $cells $macros]
puts $out [format "area um2: standard cells %.1f, macros %.1f, total %.1f" $std_area $macro_area \
  [expr {$std_area + $macro_area}]]
if {$routed} {
  set core [$block getCoreArea]
  set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
  puts $out [format "core area um2 %.1f, utilisation %.1f %%" $core_area \
    [expr {100.0 * ($std_area + $macro_area) / $core_area}]]
}

# worst slack of the paths that end at a clock, or of every path when clk is empty
proc worst {delay corner clk} {
  set args [list -path_delay $delay -scenes $corner -group_path_count 1]
  if {$clk ne ""} { lappend args -to [get_clocks $clk] }
  set slack none
  foreach path [find_timing_paths {*}$args] {
    set s [get_property $path slack]
    if {$slack eq "none" || $s < $slack} { set slack $s }
  }
  return $slack
}
proc fmt {slack} { return [expr {$slack eq "none" ? "none" : [format "%.1f" $slack]}] }

if {!$routed} {
  # Hold is repaired by delay cells, as the layout flow does after clock tree synthesis; here
  # before placement, so the figures below are after it and the figure before it is kept.
  set hold_before [worst min BC ""]
  set insts_before [llength [$block getInsts]]
  repair_timing -hold -hold_margin 0
  puts $out [format "hold repair: %d delay cells inserted; BC hold before it %s ps" \
    [expr {[llength [$block getInsts]] - $insts_before}] [fmt $hold_before]]
}

puts $out "\nworst slack ps (setup and recovery: max; hold and removal: min)"
puts $out [format "%-18s %10s %10s %10s %10s" clock "WC setup" "WC hold" "BC setup" "BC hold"]
set clock_names {}
foreach clk [all_clocks] { lappend clock_names [get_name $clk] }
foreach clk [concat [lsort $clock_names] [list ""]] {
  set row {}
  foreach corner {WC BC} {
    foreach delay {max min} {
      set slack [worst $delay $corner $clk]
      if {$clk eq ""} { set worst_all($corner,$delay) $slack }
      lappend row [fmt $slack]
    }
  }
  puts $out [format "%-18s %10s %10s %10s %10s" [expr {$clk eq "" ? "all" : $clk}] {*}$row]
}

puts $out "\nten worst paths per check and corner: slack, start, end"
foreach corner {WC BC} {
  foreach delay {max min} {
    puts $out "$corner [expr {$delay eq "max" ? "setup, recovery" : "hold, removal"}]:"
    set rows {}
    foreach path [find_timing_paths -path_delay $delay -scenes $corner -group_path_count 10 \
                    -endpoint_path_count 1 -sort_by_slack] {
      lappend rows [list [get_property $path slack] \
        [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
    }
    foreach row [lrange [lsort -real -index 0 $rows] 0 9] {
      puts $out [format "  %8.1f  %s -> %s" {*}$row]
    }
  }
}

if {$routed} {
  # signal nets with two or more pins and no wire are unrouted
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] ne "SIGNAL"} { continue }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
    if {[$net getWire] eq "NULL"} { incr unrouted }
  }
  puts $out "\nunrouted signal nets: $unrouted"
  set drc [expr {[info exists ::env(KM_DRC)] && $::env(KM_DRC) ne "" ? $::env(KM_DRC) : "none found"}]
  puts $out "router DRC violations: $drc"
}

# check_setup's findings by kind (its arguments: no input delay, no output delay, multiple clock,
# no clock, unconstrained endpoints, loops, generated clocks)
set setup_kinds {
  "ports without input delay" {1 0 0 0 0 0 0}
  "ports without output delay" {0 1 0 0 0 0 0}
  "pins with more than one clock" {0 0 1 0 0 0 0}
  "flops without a clock" {0 0 0 1 0 0 0}
  "unconstrained endpoints" {0 0 0 0 1 0 0}
  "combinational loops" {0 0 0 0 0 1 0}
  "generated clocks without a source" {0 0 0 0 0 0 1}
}
puts $out "\ncheck_setup"
foreach {kind flags} $setup_kinds {
  set found 0
  foreach error [sta::check_timing_cmd {*}$flags] { incr found [expr {[llength $error] - 1}] }
  set setup_found($kind) $found
  puts $out [format "  %-34s %d" $kind $found]
}

# ---------------------------------------------------------------- sign-off gates
set failures {}
foreach corner {WC BC} {
  foreach {delay check} {max "setup/recovery" min "hold/removal"} {
    set slack $worst_all($corner,$delay)
    if {$slack eq "none" || $slack < 0} { lappend failures "$corner $check slack [fmt $slack]" }
  }
}
foreach kind [array names setup_found] {
  if {$setup_found($kind) > 0} { lappend failures "check_setup: $setup_found($kind) $kind" }
}
if {$routed} {
  if {$unrouted > 0} { lappend failures "$unrouted unrouted nets" }
  if {$drc ne "0"} { lappend failures "router DRC violations $drc" }
}
puts $out [expr {[llength $failures] ? "\nsign-off: FAIL: [join $failures {; }]" : "\nsign-off: pass"}]
close $out

# full reports for the log
foreach corner {WC BC} {
  foreach delay {max min} {
    report_checks -path_delay $delay -scenes $corner -group_path_count 3 -fields {slew cap fanout} \
      -digits 1
  }
}
check_setup -verbose
exit [expr {[llength $failures] > 0}]
