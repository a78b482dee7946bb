# Sign-off figures of a finished layout, run by the flow's "run" target
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set out_dir $::env(SIGNOFF_DIR)
file mkdir $out_dir
set figures [open $out_dir/signoff.txt w]

# routing
set signal_nets 0
set unrouted_nets {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted_nets [$net getName]
  }
}
puts $figures "signal_nets $signal_nets"
puts $figures "unrouted_nets [llength $unrouted_nets]"
foreach name [lrange $unrouted_nets 0 9] {
  puts $figures "unrouted_net $name"
}

# timing at each corner
foreach corner $::env(CORNERS) {
  puts $figures "setup_slack_$corner [format %.1f [worst_slack -max -corner $corner]]"
  puts $figures "hold_slack_$corner [format %.1f [worst_slack -min -corner $corner]]"
  report_checks -path_delay max -corner $corner -group_path_count 5 -format end \
    > $out_dir/setup_$corner.txt
  report_checks -path_delay min -corner $corner -group_path_count 5 -format end \
    > $out_dir/hold_$corner.txt
  report_checks -path_delay max -corner $corner -fields {fanout cap slew} \
    > $out_dir/setup_path_$corner.txt
  report_checks -path_delay min -corner $corner -fields {fanout cap slew} \
    > $out_dir/hold_path_$corner.txt
}

# area
set cell_count [llength [[ord::get_db_block] getInsts]]
puts $figures "instances $cell_count"
puts $figures "core_utilization [format %.1f [expr {100.0 * [rsz::utilization]}]]"
close $figures
