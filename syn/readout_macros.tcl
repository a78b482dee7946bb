# Macro columns of eb_readout
#
# The pipeline memory register files and the derandomizer RAMs have all their
# signal pins on one vertical edge, on M4. We stack them in six columns with
# that edge facing one of three cell regions: one column on each side of the
# core, and two back-to-back pairs between the regions. The derandomizer
# RAMs sit at the top of the second pair.

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_left [ord::dbu_to_microns [$core xMin]]
set core_bottom [ord::dbu_to_microns [$core yMin]]
set core_right [ord::dbu_to_microns [$core xMax]]
set core_top [ord::dbu_to_microns [$core yMax]]

# Gap between macros of one column. Their top and bottom edges carry no
# pins, and the cut rows leave no cells in a gap this narrow.
set stack_gap 2.4

# M5 supply stripes run over the macros and drop vias onto their M4 supply
# straps. A stripe pair takes 0.3 to 0.612 um past the core edge in every
# 5.4 um, and we keep each pin edge halfway between two pairs, so no via
# lands next to the signal pins.
set stripe_pitch 5.4
set pin_edge_phase 3.156

proc pin_edge {x {rounding round}} {
  global core_left stripe_pitch pin_edge_phase
  set steps [expr "${rounding}((\$x - \$core_left - \$pin_edge_phase) / \$stripe_pitch)"]
  return [expr {$core_left + $pin_edge_phase + $steps * $stripe_pitch}]
}

set regfiles {}
set rams {}
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {$master eq "fakeregfile_128x64"} {
    lappend regfiles [$inst getName]
  } elseif {$master eq "fakeram7_256x256"} {
    lappend rams [$inst getName]
  }
}
set regfiles [lsort -dictionary $regfiles]
set rams [lsort -dictionary $rams]
if {[llength $regfiles] != 32 || [llength $rams] != 2} {
  error "readout_macros.tcl expects 32 register files and 2 RAMs,\
    found [llength $regfiles] and [llength $rams]"
}

set regfile_width 8.36
set ram_width 33.25
set ram_height 84.0

# column pin edges
set region_width [expr {($core_right - $core_left - 6 * $regfile_width) / 3.0}]
set edge_0 [pin_edge [expr {$core_left + $regfile_width}] ceil]
set edge_1 [pin_edge [expr {$core_left + 2 * $regfile_width + $region_width}]]
set edge_3 [pin_edge [expr {$core_left + 4 * $regfile_width + 2 * $region_width}]]
set edge_5 [pin_edge [expr {$core_right - $regfile_width}] floor]
set pair_a [expr {$edge_1 + $regfile_width}]
set pair_b [expr {$edge_3 + $regfile_width}]

# The RAM pair keeps a gap between its backs that puts both pin edges on
# the stripe phase.
set ram_pair_span [expr {ceil((2 * $ram_width) / $stripe_pitch) * $stripe_pitch}]
set ram_edge_left [pin_edge [expr {$pair_b - $ram_pair_span / 2.0}]]
set ram_right_x [expr {$ram_edge_left + $ram_pair_span - $ram_width}]

proc place_column {names x orient height bottom} {
  global stack_gap
  set y $bottom
  foreach name $names {
    place_macro -macro_name $name -location [list $x $y] -orientation $orient
    set y [expr {$y + $height + $stack_gap}]
  }
}

set rf_height 33.6
set left_column [lrange $regfiles 0 6]
set pair_a_left [lrange $regfiles 7 12]
set pair_a_right [lrange $regfiles 13 18]
set pair_b_left [lrange $regfiles 19 21]
set pair_b_right [lrange $regfiles 22 24]
set right_column [lrange $regfiles 25 31]

set column_height [expr {7 * $rf_height + 6 * $stack_gap}]
if {$core_bottom + $column_height > $core_top} {
  error "readout_macros.tcl: a column of seven register files needs $column_height um,\
    the core is [expr {$core_top - $core_bottom}] um high"
}

# R0 has the pins on the left edge, MY on the right.
place_column $left_column [expr {$edge_0 - $regfile_width}] MY $rf_height $core_bottom
place_column $pair_a_left $edge_1 R0 $rf_height $core_bottom
place_column $pair_a_right $pair_a MY $rf_height $core_bottom
place_column $pair_b_left $edge_3 R0 $rf_height $core_bottom
place_column $pair_b_right $pair_b MY $rf_height $core_bottom
place_column $right_column $edge_5 R0 $rf_height $core_bottom

# Snap down to the M4 pitch, so the snapping of place_macro keeps the RAMs
# inside the core.
set ram_bottom [expr {floor(($core_top - $ram_height) / 0.048) * 0.048}]
place_macro -macro_name [lindex $rams 0] -location [list $ram_edge_left $ram_bottom] -orientation R0
place_macro -macro_name [lindex $rams 1] -location [list $ram_right_x $ram_bottom] -orientation MY

# Cells keep a little further off the pin edges than the cut rows alone
# would hold them, so that the pins can fan out. The blockages are soft,
# like the halos of the macro placer, so that repair can still use the room.
set pin_keep_off 4.0
set keep_off [ord::microns_to_dbu $pin_keep_off]
foreach name [concat $regfiles $rams] {
  set inst [$block findInst $name]
  set box [$inst getBBox]
  if {[$inst getOrient] eq "R0"} {
    set x1 [expr {[$box xMin] - $keep_off}]
    set x2 [$box xMin]
  } else {
    set x1 [$box xMax]
    set x2 [expr {[$box xMax] + $keep_off}]
  }
  [odb::dbBlockage_create $block $x1 [$box yMin] $x2 [$box yMax]] setSoft
}

foreach name [concat $regfiles $rams] {
  set box [[$block findInst $name] getBBox]
  puts [format "macro %-90s %s %8.3f %8.3f" $name [[$block findInst $name] getOrient] \
    [ord::dbu_to_microns [$box xMin]] [ord::dbu_to_microns [$box yMin]]]
}
