# The port delays of a budgeted top must be referenced to a flop's clock pin.
# A macro's clock can arrive later than the flops' at BC, so a reference there
# would add that gap to the inputs' hold margin. The pins are read back from
# the constraints as OpenSTA holds them, whatever script chose them.
proc sfl_reference_pins {} {
  set handle [file tempfile path]
  close $handle
  write_sdc -no_timestamp $path
  set handle [open $path r]
  set text [read $handle]
  close $handle
  file delete $path
  set pins {}
  set matches [regexp -all -inline {\-reference_pin \[get_pins \{([^\}]+)\}\]} $text]
  if { [llength $matches] / 2 != [regexp -all -- {-reference_pin} $text] } {
    error "a -reference_pin of the written constraints is not in the form read here"
  }
  foreach {match name} $matches {
    if { [lsearch -exact $pins $name] < 0 } {
      lappend pins $name
    }
  }
  set ::sfl_unreferenced_delays 0
  foreach line [split $text "\n"] {
    if { [regexp {^set_(input|output)_delay } $line] && ![string match "*-reference_pin *" $line] } {
      incr ::sfl_unreferenced_delays
    }
  }
  return $pins
}

# Each reference pin with its cell's master and whether that is a block
proc sfl_reference_rows {} {
  set rows {}
  foreach name [sfl_reference_pins] {
    set master [[[sta::sta_to_db_pin [get_pins $name]] getInst] getMaster]
    lappend rows [list $name [$master getName] [$master isBlock]]
  }
  return $rows
}

# A budgeted top with no reference pin, or one on a block, stops the flow
proc sfl_check_reference_pins { budgeted } {
  set rows [sfl_reference_rows]
  foreach row $rows {
    lassign $row name master block
    puts "port delay reference of [current_design]: $name ($master)"
    if { $block } {
      error "port delays of [current_design] are referenced to the macro clock pin $name"
    }
  }
  if { $budgeted && ([llength $rows] == 0 || $::sfl_unreferenced_delays > 0) } {
    error "$::sfl_unreferenced_delays port delays of [current_design] have no reference pin"
  }
}
