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
# A net counts as unrouted when it joins two or more terminals and has no
# wire. Supply nets are routed by the PDN and left out.
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
set routed [design_is_routed]
if { !$routed || $unrouted > 0 } {
  lappend failures "$unrouted unrouted nets"
}

# ROUTER DRC
# Without the router's violation report the count comes from the last
# iteration in its log, and without either the check fails.
set drc_count unknown
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
set route_log $::env(LOG_DIR)/5_2_route.log
if { [file exists $drc_file] } {
  set drc_count 0
  set handle [open $drc_file r]
  foreach line [split [read $handle] "\n"] {
    if { [string match "violation type*" [string trim $line]] } {
      incr drc_count
    }
  }
  close $handle
} elseif { [file exists $route_log] } {
  set handle [open $route_log r]
  foreach line [split [read $handle] "\n"] {
    regexp {Number of violations = ([0-9]+)} $line -> drc_count
  }
  close $handle
}
if { $drc_count == "unknown" } {
  lappend failures "no router DRC report"
} elseif { $drc_count > 0 } {
  lappend failures "$drc_count router DRC violations"
}

# CELLS AND AREA
# Taps, fillers and end caps are physical only and are not counted as cells.
set cell_count 0
set macro_count 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isBlock] } {
    incr macro_count
  } elseif { [string match CORE* [$master getType]] \
      && [lsearch -exact {CORE_WELLTAP CORE_SPACER CORE_ANTENNACELL} [$master getType]] < 0 } {
    incr cell_count
  }
}
sta::redirect_string_begin
report_design_area
set area_line [sta::redirect_string_end]
if { ![regexp {Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization} $area_line -> design_area utilization] } {
  set design_area unknown
  set utilization unknown
  lappend failures "no design area"
}

# TIMING PER CORNER
set summary [open $reports/summary.txt w]
puts $summary "top                       $::env(DESIGN_NAME)"
puts $summary "standard cells            $cell_count"
puts $summary "macros                    $macro_count"
puts $summary "design area (um2)         $design_area"
puts $summary "utilization (%)           $utilization"
puts $summary "design routed             [expr { $routed ? "yes" : "no" }]"
puts $summary "unrouted nets             $unrouted"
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
