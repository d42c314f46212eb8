# =============================================================================
# final_timing.tcl : routed slack by corner and path class
# =============================================================================

# Runs inside the flow's final report, after the extracted parasitics are read.
# Run alone (make pnr-timing), it loads the finished design first.
if {[[ord::get_db] getChip] == "NULL"} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
}

# The flow sources this file inside a procedure, so the settings are global
set ::timing_file $::env(REPORTS_DIR)/6_timing.rpt
set ::paths_file  $::env(REPORTS_DIR)/6_timing_paths.rpt
set ::path_limit  100000

# =============================================================================
# Slack of one path class
# =============================================================================
# Worst slack, total negative slack and failing endpoints in ps, from one path
# per endpoint. A class with no path at all is reported as such. The path
# objects die at the next search, so each figure is taken before it.
proc class_slack {check corner args} {
  global path_limit
  set delay [expr {$check == "setup" ? "max" : "min"}]
  set worst [find_timing_paths {*}$args -path_delay $delay -scenes $corner \
               -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $worst] == 0} {
    return "none"
  }
  set worst_ps [expr {[[lindex $worst 0] slack] * 1e12}]

  set failing [find_timing_paths {*}$args -path_delay $delay -scenes $corner \
                 -group_path_count $path_limit -endpoint_path_count 1 -slack_max 0]
  if {[llength $failing] >= $path_limit} {
    error "more than $path_limit failing endpoints in one class"
  }
  set tns 0.0
  foreach path $failing {
    set tns [expr {$tns + [$path slack]}]
  }
  return [format "%.1f %.1f %d" $worst_ps [expr {$tns * 1e12}] [llength $failing]]
}

proc report_class {out check class args} {
  global paths_file
  set delay [expr {$check == "setup" ? "max" : "min"}]
  foreach corner $::env(CORNERS) {
    puts $out "$check $corner $class [class_slack $check $corner {*}$args]"
    set title [open $paths_file a]
    puts $title "\n$check $corner $class"
    close $title
    report_checks {*}$args -path_delay $delay -scenes $corner -group_path_count 10 \
      -endpoint_path_count 1 -format end >> $paths_file
  }
}

# =============================================================================
# Path classes
# =============================================================================
# Port-to-port paths are feed-throughs that the unit budget cannot meet, and
# input and output paths depend on the budget too, so each class is reported
# apart. Each is then set false to leave the next, ending with the register
# paths (flops and macros at both ends).
set out [open $::timing_file w]
close [open $::paths_file w]

foreach check {setup hold} {
  report_class $out $check all
}

# Inputs launched from pins of the whole block. They are set to the block's
# minimum delay here, whatever the layout's own constraints gave them, so that
# the class holds the list as it is now.
source [file join [file dirname $::env(POST_FINAL_REPORT_TCL)] block_pins.tcl]
set pin_ports [block_pin_ports $::env(DESIGN_NAME)]
if {[llength $pin_ports] > 0} {
  set_input_delay -min $::block_input_min -clock core_clock $pin_ports
}
foreach check {setup hold} {
  if {[llength $pin_ports] > 0} {
    report_class $out $check pin -from $pin_ports
  } else {
    foreach corner $::env(CORNERS) {
      puts $out "$check $corner pin none"
    }
  }
}

foreach check {setup hold} {
  report_class $out $check port -from [all_inputs] -to [all_outputs]
}
set_false_path -from [all_inputs] -to [all_outputs]

foreach check {setup hold} {
  report_class $out $check input -from [all_inputs]
}
set_false_path -from [all_inputs]

foreach check {setup hold} {
  report_class $out $check output -to [all_outputs]
}
set_false_path -to [all_outputs]

foreach check {setup hold} {
  report_class $out $check register
}

close $out
