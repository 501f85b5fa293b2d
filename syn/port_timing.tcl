set top $::env(SFL_TOP)
set reports $::env(SFL_REPORTS)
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
set sta_recovery_removal_checks_enabled 0

# ZERO PORT DELAYS
# With no port budget, a port path's slack gives the unit's own share of the period
set period 1876
create_clock -name clk -period $period [get_ports clk]
set data_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
set_input_delay -clock clk 0 $data_inputs
set_output_delay -clock clk 0 [all_outputs]

set_max_fanout 64 [current_design]
set_dont_use $::env(SFL_DONT_USE)
repair_design -pre_placement

# PORT BUSES
proc bus_name { port } {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  return $name
}

# A port with no timed path reads INF, or zero when it has no load at all
proc slack_delay { period port } {
  set slack [get_property $port slack_max]
  if { $slack == "INF" || $slack > 1e5 } {
    return none
  }
  if { $slack == 0 && [get_property $port direction] == "input" \
      && [llength [find_timing_paths -path_delay max -from $port]] == 0 } {
    return none
  }
  return [format "%.1f" [expr { $period - $slack }]]
}

set table [open $reports/ports.tsv w]
puts $table "# kind\tport\tto\tdelay_ps"
set far 1000000

# INPUT TO REGISTER
# Outputs require data far in the future, so only register paths count
set_output_delay -clock clk -$far [all_outputs]
foreach port $data_inputs {
  puts $table "input\t[get_full_name $port]\t-\t[slack_delay $period $port]"
}

# REGISTER TO OUTPUT
set_output_delay -clock clk 0 [all_outputs]
set_input_delay -clock clk -$far $data_inputs
foreach port [all_outputs] {
  puts $table "output\t[get_full_name $port]\t-\t[slack_delay $period $port]"
}

# INPUT TO OUTPUT
set_input_delay -clock clk 0 $data_inputs
set buses [dict create]
foreach port $data_inputs {
  dict lappend buses [bus_name $port] $port
}
set through_count 0
dict for {bus ports} $buses {
  if { [llength [find_timing_paths -path_delay max -from $ports -to [all_outputs]]] == 0 } {
    continue
  }
  foreach port $ports {
    foreach path_end [find_timing_paths -path_delay max -from $port -to [all_outputs] \
        -group_path_count 100000 -endpoint_path_count 1] {
      set delay [expr { $period - [get_property $path_end slack] }]
      set to [get_full_name [get_property $path_end endpoint]]
      puts $table [format "through\t%s\t%s\t%.1f" [get_full_name $port] $to $delay]
      incr through_count
    }
  }
}
close $table
puts "ports $top: [llength $data_inputs] input bits, [llength [all_outputs]] output bits, $through_count paths through"
