source $::env(SCRIPTS_DIR)/load.tcl
# SFL_CHECK_SDC names other constraints in the results folder (make pnr-retime)
load_design 5_route.odb [expr { [info exists ::env(SFL_CHECK_SDC)] ? $::env(SFL_CHECK_SDC) : "5_route.sdc" }]

set reports $::env(SFL_REPORTS)
file mkdir $reports
set failures {}

# PARASITICS
set clk_name [get_full_name [lindex [all_clocks] 0]]
set_propagated_clock [all_clocks]
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/5_route.spef
read_spef $::env(RESULTS_DIR)/5_route.spef

# UNROUTED NETS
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
# The router's log gives the count when its violation report is missing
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

# PORT DELAY REFERENCE
source [file join [file dirname [info script]] reference_check.tcl]
set reference_rows [sfl_reference_rows]
set reference_text {}
foreach row $reference_rows {
  lassign $row name master block
  lappend reference_text "$name ($master)"
  if { $block } {
    lappend failures "port delays referenced to the macro clock pin $name"
  }
}
if { [llength $reference_rows] == 0 } {
  set reference_text none
}
if { $::env(DESIGN_NAME) != "sfl_slice" \
    && ([llength $reference_rows] == 0 || $::sfl_unreferenced_delays > 0) } {
  lappend failures "$::sfl_unreferenced_delays port delays without a reference pin"
}

# ELECTRICAL RULES
set slew_violations [sta::max_slew_violation_count]
set capacitance_violations [sta::max_capacitance_violation_count]
sta::redirect_file_begin $reports/electrical.txt
report_check_types -max_slew -max_capacitance -violators -digits 1
sta::redirect_file_end
foreach {count name} [list $slew_violations slew $capacitance_violations capacitance] {
  if { $count > 0 } {
    lappend failures "$count max $name violations"
  }
}

# TIMING PER CORNER
# report_checks lists the reset's asynchronous group first, so each group
# gets a file of its own.
set path_count 50
set summary [open $reports/summary.txt w]
puts $summary "top                       $::env(DESIGN_NAME)"
puts $summary "standard cells            $cell_count"
puts $summary "macros                    $macro_count"
puts $summary "design area (um2)         $design_area"
puts $summary "utilization (%)           $utilization"
puts $summary "design routed             [expr { $routed ? "yes" : "no" }]"
puts $summary "unrouted nets             $unrouted"
puts $summary "router DRC violations     $drc_count"
puts $summary "port delay reference      [join $reference_text {, }]"
puts $summary "max slew violations       $slew_violations"
puts $summary "max cap violations        $capacitance_violations"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set wns [worst_slack -$delay -corner $corner]
    set tns [total_negative_slack -$delay -corner $corner]
    # A corner with no timed path reads as an enormous slack
    if { abs($wns) > 1e6 } {
      lappend failures "no $check path timed at $corner"
    }
    puts $summary [format "%-3s %-5s wns (ps)        %.1f" $corner $check $wns]
    puts $summary [format "%-3s %-5s tns (ps)        %.1f" $corner $check $tns]
    if { $wns < 0 } {
      lappend failures [format "%s %s slack %.1f ps" $corner $check $wns]
    }
    report_checks -corner $corner -path_delay $delay -path_group $clk_name \
      -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack \
      -fields {fanout cap slew} -digits 1 > $reports/${corner}_${check}_paths.txt
    set reset_check [expr { $check == "setup" ? "recovery" : "removal" }]
    report_checks -corner $corner -path_delay $delay -path_group asynchronous \
      -group_path_count 10 -endpoint_path_count 1 -sort_by_slack \
      -fields {fanout cap slew} -digits 1 > $reports/${corner}_${reset_check}_paths.txt
  }
}

# SETUP BY BOUNDARY
proc bus_name { port } {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  return $name
}

proc worst_row { corner kind name args } {
  set path_ends [find_timing_paths -corner $corner -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1 {*}$args]
  set worst ""
  set failing 0
  foreach path_end $path_ends {
    set slack [get_property $path_end slack]
    if { $slack < 0 } {
      incr failing
    }
    if { $worst == "" || $slack < [get_property $worst slack] } {
      set worst $path_end
    }
  }
  if { $worst == "" } {
    return [format "%-3s %-7s %-32s %9s %7s  %s" $corner $kind $name none 0 -]
  }
  set start [get_full_name [get_property $worst startpoint]]
  set end [get_full_name [get_property $worst endpoint]]
  return [format "%-3s %-7s %-32s %9.1f %7d  %s -> %s" $corner $kind $name \
    [get_property $worst slack] $failing $start $end]
}

set inputs [dict create]
foreach port [all_inputs] {
  set name [bus_name $port]
  if { $name != "clk" && $name != "rst_n" } {
    dict lappend inputs $name $port
  }
}
set outputs [dict create]
foreach port [all_outputs] {
  dict lappend outputs [bus_name $port] $port
}
set boundary [open $reports/setup_by_boundary.txt w]
puts $boundary [format "%-3s %-7s %-32s %9s %7s  %s" corner kind name "slack" failing \
  "worst path start -> end"]
foreach corner $::env(CORNERS) {
  puts $boundary [worst_row $corner reg2reg registers \
    -from [all_registers -clock_pins] -to [all_registers -data_pins]]
  dict for {name ports} $inputs {
    puts $boundary [worst_row $corner input $name -from $ports]
  }
  dict for {name ports} $outputs {
    puts $boundary [worst_row $corner output $name -to $ports]
  }
}
close $boundary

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
