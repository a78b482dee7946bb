# gatesyn script for one synthesis run, called by run_synth.sh with key=value words

foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: expected key=value, got '$word'"
  }
  set option($key) $value
}
foreach key {top out files sdc libs} {
  if {![info exists option($key)]} {
    error "synth.tcl: $key= is required"
  }
}
foreach {key default} {params {} models {} threads 1 effort high extra {}} {
  if {![info exists option($key)]} {
    set option($key) $default
  }
}

# file list
set sources {}
set include_dirs {}
set list_file [open $option(files) r]
foreach line [split [read $list_file] \n] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[regexp {^\+incdir\+(.*)$} $line -> dirs]} {
    foreach dir [split [string trimright $dirs +] +] {
      lappend include_dirs $dir
    }
  } elseif {[string match "-*" $line]} {
    error "synth.tcl: option '$line' in $option(files) is not handled"
  } else {
    lappend sources $line
  }
}
close $list_file

# libraries, the standard cells first for the time unit
foreach library $option(libs) {
  read_liberty $library
}
set_thread_count $option(threads)

# design
set read_options [list -top $option(top) -language 1364-2005]
foreach dir $include_dirs {
  lappend read_options -include $dir
}
foreach parameter $option(params) {
  lappend read_options -parameter $parameter
}

# Macro models are read for their ports only, and each macro stays one cell.
foreach model $option(models) {
  lappend read_options -blackbox [file rootname [file tail $model]]
}
read_rtl {*}$read_options {*}$sources {*}$option(models)

# Registers hold the value of the source, never its complement, so that the
# equivalence check can pair them.
set_design_rules -no_loops -same_polarity
read_sdc $option(sdc)

# Without -provable, eqcheck found no relation between the registers of
# eb_timing and gave no answer.
file mkdir $option(out)
synthesize -effort $option(effort) -provable {*}$option(extra) -stages $option(out)/stages

# reports
report_results > $option(out)/results.txt
report_estimate -path_count 4 > $option(out)/estimate.txt
report_checks -path_count 20 > $option(out)/paths.txt
report_checks -path_count 200 -format end > $option(out)/endpoints.txt
report_cell_usage > $option(out)/cells.txt
report_design_area > $option(out)/area.txt
report_wns -max > $option(out)/wns.txt
report_tns -max > $option(out)/tns.txt
report_memories > $option(out)/memories.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $option(out)/drv.txt

set latch_list [open $option(out)/latches.txt w]
foreach cell [all_registers -level_sensitive -cells] {
  puts $latch_list [get_full_name $cell]
}
close $latch_list

set macro_list [open $option(out)/macros.txt w]
foreach cell [get_cells -filter "is_macro == true"] {
  puts $macro_list [get_property $cell ref_name]
}
close $macro_list

write_netlist $option(out)/netlist.v
