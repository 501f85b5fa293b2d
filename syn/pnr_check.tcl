source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc

set reports $::env(SFL_REPORTS)
file mkdir $reports
set failures {}

# PARASITICS
set_propagated_clock [all_clocks]
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/5_route.spef
read_spef $::env(RESULTS_DIR)/5_route.spef

# ROUTING
set routed [design_is_routed]
if { !$routed } {
  lappend failures "unrouted nets"
}

set drc_count 0
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { [file exists $drc_file] } {
  set handle [open $drc_file r]
  foreach line [split [read $handle] "\n"] {
    if { [string match "violation type*" [string trim $line]] } {
      incr drc_count
    }
  }
  close $handle
}
if { $drc_count > 0 } {
  lappend failures "$drc_count router DRC violations"
}

# TIMING PER CORNER
set summary [open $reports/summary.txt w]
puts $summary "design routed             [expr { $routed ? "yes" : "no" }]"
puts $summary "router DRC violations     $drc_count"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set wns [worst_slack -$delay -corner $corner]
    set tns [total_negative_slack -$delay -corner $corner]
    puts $summary [format "%-3s %-5s wns (ps)        %.1f" $corner $check $wns]
    puts $summary [format "%-3s %-5s tns (ps)        %.1f" $corner $check $tns]
    if { $wns < 0 } {
      lappend failures [format "%s %s slack %.1f ps" $corner $check $wns]
    }
    report_checks -corner $corner -path_delay $delay -group_path_count 10 \
      -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 \
      > $reports/${corner}_${check}_paths.txt
  }
}
sta::redirect_file_begin $reports/area.txt
report_design_area
report_cell_usage
sta::redirect_file_end

if { [llength $failures] == 0 } {
  puts $summary "result                    PASS"
} else {
  puts $summary "result                    FAIL ([join $failures {, }])"
}
close $summary
