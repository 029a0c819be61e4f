set report_file $::env(REPORTS_DIR)/signoff.txt
set out [open $report_file w]

# slack by corner, over the block and from input to output ports
set inputs [all_inputs -no_clocks]
set outputs [all_outputs]
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    set slack [worst_slack -$delay -corner $corner]
    set tns [total_negative_slack -$delay -corner $corner]
    puts $out [format "slack %s %s %.1f %.1f" $corner $kind $slack $tns]

    set paths [find_timing_paths -from $inputs -to $outputs -path_delay $delay -corner $corner -sort_by_slack]
    if {[llength $paths] == 0} {
      puts $out "ports $corner $kind none"
      continue
    }
    set path [lindex $paths 0]
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    puts $out [format "ports %s %s %.1f %s %s" $corner $kind [get_property $path slack] $start $end]
  }
}

# routed nets
set block [ord::get_db_block]
set signal_nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $out "nets $signal_nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $out "unrouted $name"
}

# cells and area
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER CORE_WELLTAP ENDCAP}} {
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
set die [$block getDieArea]
puts $out [format "cells %d %.1f" $cells $area]
puts $out [format "die %.2f %.2f" [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]]
close $out
