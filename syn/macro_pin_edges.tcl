# Keep M3 and M5 wires off the pin edge of every RAM macro
#
# The macros' M4 supply straps end 48 nm inside the pin edge and are wide
# enough to need 72 nm to any other M4 shape. A via that the router drops
# onto M4 right at the edge, in front of a strap, cannot be mended, so we
# block M3 and M5 in a thin strip along the edge. The pins are then reached
# on M4 from outside, along their own tracks.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set strip_out [ord::microns_to_dbu 0.15]
set strip_in [ord::microns_to_dbu 0.1]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set pins_left [$box xMax]
  set pins_right [$box xMin]
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set pin_box [$iterm getBBox]
    set pins_left [expr {min($pins_left, [$pin_box xMin])}]
    set pins_right [expr {max($pins_right, [$pin_box xMax])}]
  }

  # Signal pins on one vertical edge are what these macros have. Others
  # are left alone and told.
  if {$pins_right <= [$box xMin] + $strip_in} {
    set x1 [expr {[$box xMin] - $strip_out}]
    set x2 [expr {[$box xMin] + $strip_in}]
  } elseif {$pins_left >= [$box xMax] - $strip_in} {
    set x1 [expr {[$box xMax] - $strip_in}]
    set x2 [expr {[$box xMax] + $strip_out}]
  } else {
    puts "macro_pin_edges.tcl: [$inst getName] has no single vertical pin edge, no strip"
    continue
  }
  foreach layer {M3 M5} {
    odb::dbObstruction_create $block [$tech findLayer $layer] $x1 [$box yMin] $x2 [$box yMax]
  }
  puts "macro_pin_edges.tcl: M3 and M5 kept off [ord::dbu_to_microns $x1] to\
    [ord::dbu_to_microns $x2] um beside [$inst getName]"
}
