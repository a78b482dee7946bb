# Macro row of the bunch-position tables
#
# Every table of eb_bunch_ped and eb_bunch_learn is an eb_ram_1p of two
# fakeram7_2048x39, each with its signal pins on one vertical edge on M4.
# We stand the macros in one row along the bottom of the core, the two
# macros of a table facing each other across a channel of cells, and the
# tables back to back. Register files, as in the whole slice, go along the
# top of the core with their pins facing open rows.

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_left [ord::dbu_to_microns [$core xMin]]
set core_bottom [ord::dbu_to_microns [$core yMin]]
set core_right [ord::dbu_to_microns [$core xMax]]
set core_top [ord::dbu_to_microns [$core yMax]]

# Pin edges sit halfway between two pairs of M5 supply stripes, as in
# readout_macros.tcl, so that no via onto the macro straps lands next to a pin.
set stripe_pitch 5.4
set pin_edge_phase 3.156

proc pin_edge {x {rounding round}} {
  global core_left stripe_pitch pin_edge_phase
  set steps [expr "${rounding}((\$x - \$core_left - \$pin_edge_phase) / \$stripe_pitch)"]
  return [expr {$core_left + $pin_edge_phase + $steps * $stripe_pitch}]
}

proc on_stripe_pitch {length} {
  global stripe_pitch
  return [expr {ceil($length / $stripe_pitch - 1e-6) * $stripe_pitch}]
}

set tables {}
set regfiles {}
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {$master eq "fakeram7_2048x39"} {
    lappend tables [$inst getName]
  } elseif {$master eq "fakeregfile_128x64"} {
    lappend regfiles [$inst getName]
  } elseif {[[$inst getMaster] isBlock]} {
    error "bunch_macros.tcl places no $master ([$inst getName])"
  }
}

# Sorted names keep the two macros of one table together.
set tables [lsort -dictionary $tables]
set regfiles [lsort -dictionary $regfiles]
set pairs [expr {[llength $tables] / 2}]
if {$pairs == 0 || [llength $tables] % 2 != 0} {
  error "bunch_macros.tcl expects the table macros in pairs, found [llength $tables]"
}

set table_width 20.33
set table_height 166.6
set regfile_width 8.36
set regfile_height 33.6

# The widest channel on the stripe pitch that fits the core. Each pair
# takes a whole number of stripe pitches, so that every pin edge keeps the
# phase.
set first_edge [pin_edge [expr {$core_left + $table_width}] ceil]
set core_width [expr {$core_right - $first_edge - $table_width}]
set channel [expr {floor($core_width / $pairs / $stripe_pitch) * $stripe_pitch}]
while {$channel > 0} {
  set pair_pitch [on_stripe_pitch [expr {$channel + 2 * $table_width}]]
  set span [expr {($pairs - 1) * $pair_pitch + $channel + $table_width}]
  if {$first_edge + $span <= $core_right} {
    break
  }
  set channel [expr {$channel - $stripe_pitch}]
}

# Rows narrower than 14 um beside a macro get no tap cells.
if {$channel < 18} {
  error "bunch_macros.tcl: the core leaves channels of $channel um, 18 um are needed"
}
if {$core_bottom + $table_height > $core_top} {
  error "bunch_macros.tcl: the core is [expr {$core_top - $core_bottom}] um high,\
    the table macros need $table_height um"
}

# R0 has the pins on the left edge, MY on the right.
set pin_sides {}
for {set pair 0} {$pair < $pairs} {incr pair} {
  set left_edge [expr {$first_edge + $pair * $pair_pitch}]
  set right_edge [expr {$left_edge + $channel}]
  set left_name [lindex $tables [expr {2 * $pair}]]
  set right_name [lindex $tables [expr {2 * $pair + 1}]]
  place_macro -macro_name $left_name -location [list [expr {$left_edge - $table_width}] $core_bottom] \
    -orientation MY
  place_macro -macro_name $right_name -location [list $right_edge $core_bottom] -orientation R0
}

# register files along the top, evenly spread, pins to the left
set regfile_bottom [expr {floor(($core_top - $regfile_height) / 0.048) * 0.048}]
set count [llength $regfiles]
for {set index 0} {$index < $count} {incr index} {
  set x [pin_edge [expr {$core_left + ($index + 1) * ($core_right - $core_left) / ($count + 1)}]]
  place_macro -macro_name [lindex $regfiles $index] -location [list $x $regfile_bottom] -orientation R0
}

# Cells keep 4 um off every pin edge, in a soft blockage like the halos of
# the macro placer, so that repair can still use the room.
set keep_off [ord::microns_to_dbu 4.0]
foreach name [concat $tables $regfiles] {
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

puts [format "bunch_macros.tcl: %d table pairs, channel %.1f um, pair pitch %.1f um" \
  $pairs $channel $pair_pitch]
foreach name [concat $tables $regfiles] {
  set inst [$block findInst $name]
  set box [$inst getBBox]
  puts [format "macro %-80s %s %8.3f %8.3f" $name [$inst getOrient] \
    [ord::dbu_to_microns [$box xMin]] [ord::dbu_to_microns [$box yMin]]]
}
