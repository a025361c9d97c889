# ============================================================================
# feedthrough.tcl : ports of a wire through the layout side by side
# ============================================================================
# A net that joins ports only, with no cell on it, is a wire between two
# sub-modules that passes through the parent. Its ports are placed next to
# each other, because the pin placer would otherwise scatter them over the
# edges and route each such wire across the die.
set groups 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getITermCount] > 0 || [$net getBTermCount] < 2} {
    continue
  }
  set pins {}
  foreach bterm [$net getBTerms] {
    lappend pins [$bterm getName]
  }
  set_io_pin_constraint -group -order -pin_names $pins
  incr groups
}
puts "feedthrough: $groups port groups"
