set sta_recovery_removal_checks_enabled 0

# PIN GROUPS
# Both ends of a combinational path through a unit face the same neighbour in
# the slice, so their buses are placed as one group on one edge. Spread around
# the die, such a path would cross it twice.
set pin_groups {
  sfl_wbb {pipe_wbb_lookup_p1 wbb_pipe_lookup_p1}
}
set block [ord::get_db_block]
set design [$block getName]

# CORE MARGINS
# The fill engine's 6,478 ports need 7,720 pin slots from a wider margin
# around its 40% core, where the default gives 3,304. The margin is set here
# because an edit of config.mk makes every netlist digest stale.
set core_margins {
  sfl_fill_engine 55
}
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
