set top $::env(SFL_TOP)
set reports $::env(SFL_REPORTS)
set path_count 50
file mkdir $reports

# DESIGN
foreach lef $::env(SFL_LEFS) {
  read_lef $lef
}
foreach lib $::env(SFL_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SFL_NETLIST)
link_design $top
read_sdc $::env(SFL_SDC)

# The reset tree is one unbuffered net until placement, so only data pins are timed
set sta_recovery_removal_checks_enabled 0

# HIGH-FANOUT NETS
set_max_fanout 64 [current_design]
report_check_types -max_fanout -violators > $reports/high_fanout.txt
set unbuffered_wns [worst_slack -max]

# BUFFERING
# High-fanout nets (a write mask bit reaches every macro column) are buffered
# by gain without wires, as the layout will, so that paths show the logic.
set_dont_use $::env(SFL_DONT_USE)
repair_design -pre_placement

# CONSTRAINT CHECKS
# check_setup prints nothing for a clean design, so its result is written as
# the last line, and make takes the report as clean only when that line is
# all it holds
sta::redirect_file_begin $reports/check_setup.txt
set setup_clean [check_setup -verbose]
sta::redirect_file_end
set check_report [open $reports/check_setup.txt a]
puts $check_report [expr { $setup_clean ? "check_setup: clean" : "check_setup: problems" }]
close $check_report

# CELLS AND AREA
set cell_count 0
set macro_count 0
set std_area 0.0
set macro_area 0.0
foreach cell [get_cells *] {
  set area [get_property [get_property $cell liberty_cell] area]
  if { [get_property $cell is_memory] } {
    incr macro_count
    set macro_area [expr { $macro_area + $area }]
  } else {
    incr cell_count
    set std_area [expr { $std_area + $area }]
  }
}

# LOGIC DEPTH AND FANOUT
# Depth counts buffers but not the launching flop or macro
proc path_shape { path_end } {
  set depth 0
  set fanout 0
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if { [get_property $pin is_port] || [get_property $pin direction] != "output" } {
      continue
    }
    incr depth
    set loads [llength [get_pins -quiet -of_objects [get_nets -of_objects $pin] \
      -filter "direction == input"]]
    if { $loads > $fanout } {
      set fanout $loads
    }
  }
  if { ![get_property [get_property $path_end startpoint] is_port] } {
    incr depth -1
  }
  return [list $depth $fanout]
}

proc path_row { path_end } {
  lassign [path_shape $path_end] depth fanout
  return [format "%9.1f  %5d  %6d  %-72s  %s" [get_property $path_end slack] $depth $fanout \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

set header [format "%9s  %5s  %6s  %-72s  %s" "slack" "depth" "fanout" "startpoint" "endpoint"]

# WORST PATHS
set table [open $reports/paths.txt w]
puts $table $header
foreach path_end [find_timing_paths -path_delay max -sort_by_slack \
    -group_path_count $path_count -endpoint_path_count 1] {
  puts $table [path_row $path_end]
}
close $table

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $reports/worst_paths.txt
report_checks -path_delay min -group_path_count 10 -endpoint_path_count 1 \
  -digits 1 > $reports/hold_paths.txt

# PATH CLASSES
set data_inputs [all_inputs -no_clocks]
set register_clocks [all_registers -clock_pins]
set register_data [all_registers -data_pins]
set classes [dict create \
  reg2reg [list -from $register_clocks -to $register_data] \
  in2reg [list -from $data_inputs -to $register_data] \
  reg2out [list -from $register_clocks -to [all_outputs]] \
  in2out [list -from $data_inputs -to [all_outputs]]]

set class_table [open $reports/classes.txt w]
puts $class_table [format "%-8s  %s" "class" $header]
set class_slack [dict create]
dict for {class filter} $classes {
  set path_end [find_timing_paths -path_delay max -sort_by_slack {*}$filter]
  if { $path_end == "" } {
    puts $class_table [format "%-8s  %9s" $class "none"]
    dict set class_slack $class none
  } else {
    puts $class_table [format "%-8s  %s" $class [path_row $path_end]]
    dict set class_slack $class [format "%.1f" [get_property $path_end slack]]
  }
}
close $class_table

# FAILING ENDPOINTS
set wns [worst_slack -max]
set tns [total_negative_slack -max]
set failing [llength [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max -0.001]]

# SUMMARY
set summary [open $reports/summary.txt w]
puts $summary "top                       $top"
puts $summary "clock period (ps)         1876"
puts $summary [format "worst setup slack (ps)    %.1f" $wns]
puts $summary [format "total negative slack (ps) %.1f" $tns]
puts $summary [format "wns before buffering (ps) %.1f" $unbuffered_wns]
puts $summary "failing endpoints         $failing"
dict for {class slack} $class_slack {
  puts $summary [format "worst %-7s slack (ps)  %s" $class $slack]
}
puts $summary "standard cells            $cell_count"
puts $summary [format "standard cell area (um2)  %.1f" $std_area]
puts $summary "macros                    $macro_count"
puts $summary [format "macro area (um2)          %.1f" $macro_area]
close $summary

puts [format "sta %s: wns %.1f ps (reg2reg %s), tns %.1f ps, %d failing endpoints, %d cells, %.0f um2, %d macros" \
  $top $wns [dict get $class_slack reg2reg] $tns $failing $cell_count $std_area $macro_count]
