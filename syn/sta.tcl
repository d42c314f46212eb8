# =============================================================================
# sta.tcl : slow-corner timing and size of the synthesized netlist
# =============================================================================

foreach lib $::env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $::env(STA_NETLIST)
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)

# The reset net has no buffer tree before placement, so its fanout delay means
# nothing here and only data pins are timed
set_false_path -from [get_ports i_rst_n]

set report_dir $::env(STA_REPORT_DIR)

# =============================================================================
# Timing
# =============================================================================
report_checks -path_delay max -group_path_count 20 -format summary > $report_dir/sta_paths.txt

report_checks -path_delay max -group_path_count 20 -format full > $report_dir/sta_paths_full.txt

set summary [open $report_dir/sta_summary.txt w]
puts $summary "worst_slack_ps [expr {[sta::worst_slack_cmd max] * 1e12}]"
puts $summary "tns_ps [expr {[sta::total_negative_slack_cmd max] * 1e12}]"
puts $summary "failing_endpoints [sta::endpoint_violation_count max]"

# Register to register alone, apart from the port budgets of a unit run
set reg_paths [find_timing_paths -from [all_registers -clock_pins] \
                 -to [all_registers -data_pins] -path_delay max \
                 -group_path_count 1 -endpoint_path_count 1]
if {[llength $reg_paths] == 0} {
  error "no register-to-register path"
}
puts $summary "reg_worst_slack_ps [expr {[[lindex $reg_paths 0] slack] * 1e12}]"
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -path_delay max -group_path_count 20 -format summary > $report_dir/sta_reg_paths.txt

# =============================================================================
# Cells, flops and area by child instance of the top
# =============================================================================
set flops [dict create]
foreach reg [all_registers -cells] {
  dict set flops [get_full_name $reg] 1
}

foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} {
    continue
  }
  set name [get_full_name $cell]
  set ref  [get_property $cell ref_name]
  set area [get_property [get_property $cell liberty_cell] area]
  set slash [string first / $name]
  set unit [expr {$slash < 0 ? "top" : [string range $name 0 [expr {$slash - 1}]]}]
  set macro [regexp {^fake} $ref]
  set flop [expr {!$macro && [dict exists $flops $name]}]
  puts $summary "cell $unit $ref $flop $macro $area"
}
close $summary
