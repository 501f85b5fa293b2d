# CLOCK PINS
proc sfl_clock_pins {} {
  set macro_pins {}
  set register_pins {}
  foreach cell [get_cells *] {
    if { ![[[sta::sta_to_db_inst $cell] getMaster] isBlock] } {
      continue
    }
    foreach pin [get_pins -of_objects $cell] {
      set iterm [sta::sta_to_db_pin $pin]
      set net [$iterm getNet]
      if { [$iterm isInputSignal] && $net != "NULL" && [$net getSigType] == "CLOCK" } {
        lappend macro_pins $pin
      }
    }
  }
  foreach pin [all_registers -clock_pins] {
    if { ![[[[sta::sta_to_db_pin $pin] getInst] getMaster] isBlock] } {
      lappend register_pins $pin
    }
  }
  return [list $macro_pins $register_pins]
}

# Early and late arrival of the rising clock edge at a pin in one corner
proc sfl_arrivals { pin corner } {
  sta::redirect_string_begin
  report_arrival -scene [get_scenes $corner] -digits 3 $pin
  set text [sta::redirect_string_end]
  if { [regexp {\^\) r ([-0-9.]+):([-0-9.]+)} $text -> early late] } {
    return [list $early $late]
  }
  return {}
}

proc sfl_latency_row { name pins corner } {
  set count 0
  set early_sum 0.0
  set late_sum 0.0
  set least ""
  set most ""
  foreach pin $pins {
    set arrivals [sfl_arrivals $pin $corner]
    if { [llength $arrivals] != 2 } {
      continue
    }
    lassign $arrivals early late
    incr count
    set early_sum [expr { $early_sum + $early }]
    set late_sum [expr { $late_sum + $late }]
    if { $least == "" || $early < $least } {
      set least $early
    }
    if { $most == "" || $late > $most } {
      set most $late
    }
  }
  if { $count == 0 } {
    return [format "%-3s %-9s %6d %9s %9s %9s %9s" $corner $name 0 - - - -]
  }
  return [format "%-3s %-9s %6d %9.1f %9.1f %9.1f %9.1f" $corner $name $count $least \
    [expr { $early_sum / $count }] [expr { $late_sum / $count }] $most]
}

# LATENCY PER CORNER
lassign [sfl_clock_pins] macro_pins register_pins
puts "clock latency (ps), least and mean of the early arrivals, mean and most of the late ones"
puts [format "%-3s %-9s %6s %9s %9s %9s %9s" corner sinks pins least early late most]
foreach corner $::env(CORNERS) {
  puts [sfl_latency_row macros $macro_pins $corner]
  puts [sfl_latency_row registers $register_pins $corner]
}
