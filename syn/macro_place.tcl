# Every macro has its pins on one short edge, so macros stand back to back in pairs and each pin
# edge faces a channel that is kept wide enough for the pins to fan out. Macros taller than a
# quarter of the core fill a row at the bottom and a row at the top, the others a row across the
# middle.
set block [ord::get_db_block]
set core [$block getCoreArea]
set core_x0 [ord::dbu_to_microns [$core xMin]]
set core_y0 [ord::dbu_to_microns [$core yMin]]
set core_x1 [ord::dbu_to_microns [$core xMax]]
set core_y1 [ord::dbu_to_microns [$core yMax]]
set edge_margin 4.0
set back_gap 1.0
set min_channel 8.0

# macros by height
set tall {}
set short {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set height [ord::dbu_to_microns [$master getHeight]]
  if {$height > 0.25 * ($core_y1 - $core_y0)} {
    lappend tall [$inst getName]
  } else {
    lappend short [$inst getName]
  }
}
set tall [lsort -dictionary $tall]
set short [lsort -dictionary $short]

proc master_size {name} {
  set master [[[ord::get_db_block] findInst $name] getMaster]
  return [list [ord::dbu_to_microns [$master getWidth]] [ord::dbu_to_microns [$master getHeight]]]
}

# one row of back-to-back pairs, spread evenly over the core width
proc place_row {names y flipped x0 x1 back_gap min_channel} {
  if {[llength $names] == 0} {
    return
  }
  lassign [master_size [lindex $names 0]] width height
  set pairs [expr {([llength $names] + 1) / 2}]
  set pair_width [expr {2 * $width + $back_gap}]
  set channel [expr {($x1 - $x0 - $pairs * $pair_width) / ($pairs + 1)}]
  if {$channel < $min_channel} {
    utl::error FLW 1 [format "%d macros of %.1f um leave channels of %.1f um, under %.1f" \
      [llength $names] $width $channel $min_channel]
  }
  set left_orient [expr {$flipped ? "MX" : "R0"}]
  set right_orient [expr {$flipped ? "R180" : "MY"}]
  set x [expr {$x0 + $channel}]
  foreach {left right} $names {
    place_macro -macro_name $left -location [list $x $y] -orientation $left_orient
    if {$right ne ""} {
      place_macro -macro_name $right -location [list [expr {$x + $width + $back_gap}] $y] \
        -orientation $right_orient
    }
    set x [expr {$x + $pair_width + $channel}]
  }
  puts [format "macro row at %.1f um: %d macros, channels of %.1f um" $y [llength $names] $channel]
}

# tall macros, bottom and top rows
set half [expr {([llength $tall] + 1) / 2}]
set bottom [lrange $tall 0 [expr {$half - 1}]]
set top [lrange $tall $half end]
if {[llength $tall] > 0} {
  lassign [master_size [lindex $tall 0]] tall_width tall_height
  place_row $bottom [expr {$core_y0 + $edge_margin}] 0 $core_x0 $core_x1 $back_gap $min_channel
  place_row $top [expr {$core_y1 - $edge_margin - $tall_height}] 1 $core_x0 $core_x1 $back_gap \
    $min_channel
}

# short macros, across the middle
if {[llength $short] > 0} {
  lassign [master_size [lindex $short 0]] short_width short_height
  set middle [expr {($core_y0 + $core_y1 - $short_height) / 2}]
  place_row $short $middle 0 $core_x0 $core_x1 $back_gap $min_channel
}

# The pins are small squares on M4 beside the ends of the macros' own M4 supply rails. A via
# dropped onto a pin needs an M4 patch that reaches those rails, so M5 is blocked over each pin
# edge and every pin leaves on M4 first.
set pin_layer [[ord::get_db_tech] findLayer M5]
set keep_out_outside [ord::microns_to_dbu 0.3]
set keep_out_inside [ord::microns_to_dbu 0.1]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  $inst setPlacementStatus FIRM
  set box [$inst getBBox]
  if {[$inst getOrient] in {R0 MX}} {
    set edge [$box xMin]
    set x0 [expr {$edge - $keep_out_outside}]
    set x1 [expr {$edge + $keep_out_inside}]
  } else {
    set edge [$box xMax]
    set x0 [expr {$edge - $keep_out_inside}]
    set x1 [expr {$edge + $keep_out_outside}]
  }
  odb::dbObstruction_create $block $pin_layer $x0 [$box yMin] $x1 [$box yMax]
}
