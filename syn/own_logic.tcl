# ============================================================================
# own_logic.tcl : cut laid-out sub-modules out of a parent
# ============================================================================
# Runs in the flow's canonicalize step after the frontend has read the parent
# with the modules of SYNTH_BLACKBOXES as black boxes. Every instance of them
# is removed, and each of its pins becomes a port of the parent, named after
# the instance and the pin.
set top $::env(DESIGN_NAME)
set separator __

# ----------------------------------------------------------------------------
# Instances to cut
# ----------------------------------------------------------------------------
set cut {}
foreach module $::env(SYNTH_BLACKBOXES) {
  set found [tee -q -s result.string select -list $top/t:$module]
  if {[string trim $found] eq ""} {
    error "no instance of $module in $top"
  }
  foreach path [split [string trim $found] "\n"] {
    puts "own_logic: cut $path ($module)"
    lappend cut $path
  }
}

# Generate-block names carry brackets and dots, which would give escaped port
# names that the layout tools take for bus bits, so the instances are renamed
# to plain identifiers first.
yosys cd $top
set plain {}
foreach path $cut {
  set name [string range $path [string length $top/] end]
  set new [regsub -all {[^A-Za-z0-9_]+} $name _]
  set new [string trim $new _]
  if {$new ne $name} {
    if {[tee -q -s result.string select -list c:$new w:$new] ne ""} {
      error "cannot rename $name in $top, $new is taken"
    }
    yosys rename $name $new
  }
  lappend plain $top/$new
}
yosys cd ..

# ----------------------------------------------------------------------------
# Instance pins to ports
# ----------------------------------------------------------------------------
expose -evert -sep $separator {*}$plain

set left [tee -q -s result.string select -list $top/t:[join $::env(SYNTH_BLACKBOXES) " $top/t:"]]
if {[string trim $left] ne ""} {
  error "instances left in $top: $left"
}
