# The flow sources this file inside a procedure, so the STA switch must be
# set by its global name, or the recovery checks stay on.
set ::sta_recovery_removal_checks_enabled 0

# PORT DELAY REFERENCE
# Every top but the slice has budgeted port delays
source [file join [file dirname [info script]] reference_check.tcl]
sfl_check_reference_pins [expr { $::env(DESIGN_NAME) != "sfl_slice" }]

# PIN GROUPS
# Both ends of a combinational path through a unit face the same neighbour in
# the slice, so their buses are placed as one group on one edge. Spread around
# the die, such a path would cross it twice. The write-back buffer's lookup no
# longer passes through it, and its layouts were made with the answer grouped.
set pin_groups {
  sfl_wbb {wbb_pipe_lookup_p1}
}
set block [ord::get_db_block]
set design [$block getName]

# CORE MARGINS
# A part with more pins than the edge of a 40% core holds is drawn at 40%
# inside a wider margin, which leaves about a fifth of the pin slots on M4
# and M5 spare. The margins are set here because an edit of config.mk makes
# every netlist digest stale.
set core_margins {}
# Sized for 6,535 pins. Its 2,321 pins would fit the default margin, and its
# layout was made with this one.
dict set core_margins sfl_fill_engine 55
# Its 2,573 pins outnumber the 1,764 slots of the default margin.
dict set core_margins sfl_data_access 20
# Its 4,734 pins fill 73% of the 6,492 slots that this margin gives.
dict set core_margins sfl_data_read 43
# Its 4,672 pins outnumber the 4,352 slots of the default margin.
dict set core_margins sfl_mshr_table 18
if { [dict exists $core_margins $design] && [[$block getDieArea] dx] == 0 } {
  set ::env(CORE_MARGIN) [dict get $core_margins $design]
  puts "core margin of $design: $::env(CORE_MARGIN) um"
}

if { [dict exists $pin_groups $design] && [[$block getDieArea] dx] > 0 && ![all_pins_placed] } {
  set pattern "^([join [dict get $pin_groups $design] |])(\\\[|$)"
  set names {}
  foreach bterm [$block getBTerms] {
    if { [regexp $pattern [$bterm getName]] } {
      lappend names [$bterm getName]
    }
  }
  if { [llength $names] == 0 } {
    error "no pin of $design matches the pin group [dict get $pin_groups $design]"
  }
  puts "pin group of $design: [llength $names] pins of [dict get $pin_groups $design]"
  set_io_pin_constraint -group -order -pin_names $names
}
