set sta_recovery_removal_checks_enabled 0

# PIN GROUPS
# A unit laid out alone has its pins spread around the die, while in the
# slice the two ends of a combinational path through it face the same
# neighbour. Such a path then crosses the die twice over. The buses of each
# listed path are placed as one group on one edge instead. The group is set
# once the core exists and before the pins are placed, and the database keeps
# it for the pin placement step.
set pin_groups {
  sfl_wbb {pipe_wbb_lookup_p1 wbb_pipe_lookup_p1}
}
set block [ord::get_db_block]
set design [$block getName]

# CORE MARGINS
# A part with wide buses can have more ports than the edge of its die holds.
# The MSHR file's fill engine has 6,478, and its core at 40% gives a die of
# 323 um around with 3,304 pin slots, so the pin placer stops. Its core keeps
# 40% inside a wider margin, which gives 7,720 slots. The margin is set here,
# before the floorplan exists, rather than in config.mk, whose every edit
# makes the gate-level netlists' digest stale.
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
