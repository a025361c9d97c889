# ============================================================================
# signoff.tcl : routing status and slack per corner
# ============================================================================
# This runs after the final report, with the extracted parasitics loaded,
# because the flow reports the worst slack over both corners only.
set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_file w]
set block   [ord::get_db_block]
set die     [$block getDieArea]
set dbu     [$block getDbUnitsPerMicron]
puts $signoff [format "die %.1f x %.1f" [expr {[$die dx] / double($dbu)}] [expr {[$die dy] / double($dbu)}]]

# ----------------------------------------------------------------------------
# Routing status
# ----------------------------------------------------------------------------
set signal_nets   0
set unrouted_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $signoff "signal nets   $signal_nets"
puts $signoff "unrouted nets $unrouted_nets"

# ----------------------------------------------------------------------------
# Power grid, macro supply pins included
# ----------------------------------------------------------------------------
foreach net {VDD VSS} {
  set status [expr {[catch {check_power_grid -net $net}] ? "open" : "connected"}]
  puts $signoff "power grid $net $status"
}

# ----------------------------------------------------------------------------
# Worst slack per corner
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  foreach check {setup hold} path_delay {max min} {
    set slack [sta::worst_slack -corner $corner -$path_delay]
    puts $signoff [format "%-5s %-5s %8.3f" $check $corner $slack]
  }
}
close $signoff
