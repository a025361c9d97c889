# ============================================================================
# sta.tcl : unit figures and pre-placement setup timing
# ============================================================================
set netlist  $::env(NVU_NETLIST)
set sdc      $::env(NVU_SDC)
set top      $::env(DESIGN_NAME)
set platform $::env(NVU_PLATFORM_DIR)
set srams    $::env(NVU_SRAM_DIR)

# ----------------------------------------------------------------------------
# Libraries and design
# ----------------------------------------------------------------------------
read_lef $platform/lef/sg13g2_tech.lef
read_lef $platform/lef/sg13g2_stdcell.lef
foreach lef [glob $srams/../lef/RM_IHPSG13_*.lef] { read_lef $lef }

define_corners slow fast
read_liberty -corner slow $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $platform/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
foreach lib [glob $srams/*_slow_1p08V_125C.lib] { read_liberty -corner slow $lib }
foreach lib [glob $srams/*_fast_1p32V_m55C.lib] { read_liberty -corner fast $lib }

read_verilog $netlist
link_design $top
read_sdc $sdc

# ----------------------------------------------------------------------------
# Cells, flops, macros and area per unit, as synthesized
# ----------------------------------------------------------------------------
proc unit_of {name} {
  set path [split $name /]
  expr {[llength $path] > 1 ? [lindex $path 0] : "(top)"}
}

proc unit_of_pin {name} {
  set path [split $name /]
  expr {[llength $path] > 2 ? [lindex $path 0] : "(top)"}
}

set units {}
array set count {}
array set area {}
array set flops {}
array set unit_macros {}

foreach cell [get_cells -hierarchical *] {
  if {[get_property $cell is_hierarchical]} { continue }
  set unit [unit_of [get_full_name $cell]]
  if {![info exists count($unit)]} {
    lappend units $unit
    set count($unit) 0
    set area($unit) 0.0
    set flops($unit) 0
    set unit_macros($unit) 0
  }
  incr count($unit)
  set area($unit) [expr {$area($unit) + [get_property [get_property $cell liberty_cell] area]}]
  if {[string match RM_IHPSG13_* [get_property $cell ref_name]]} { incr unit_macros($unit) }
}
if {[llength $units] < 2} { error "no unit hierarchy in $netlist" }

foreach cell [all_registers -cells] {
  if {[string match RM_IHPSG13_* [get_property $cell ref_name]]} { continue }
  incr flops([unit_of [get_full_name $cell]])
}

puts "== Units"
puts [format "%-28s %9s %8s %6s %14s" Instance Cells Flops Macros "Area, um2"]
foreach total {cells flops macros area} { set total_$total 0 }
foreach unit [lsort $units] {
  puts [format "%-28s %9d %8d %6d %14.0f" $unit $count($unit) $flops($unit) \
    $unit_macros($unit) $area($unit)]
  incr total_cells $count($unit)
  incr total_flops $flops($unit)
  incr total_macros $unit_macros($unit)
  set total_area [expr {$total_area + $area($unit)}]
}
puts [format "%-28s %9d %8d %6d %14.0f" Total $total_cells $total_flops $total_macros $total_area]
puts "== Macros $total_macros"

# ----------------------------------------------------------------------------
# Setup timing, data pins only
# ----------------------------------------------------------------------------
# Synthesis leaves flop outputs unbuffered (one flop drives 3,877 pins) and ABC chains buffers
# on wide nets, so both are replaced by fanout trees, as the flow does before placement, and
# timed with zero wire load.
set_dont_use [get_lib_cells */sg13g2_dlygate*]
remove_buffers
repair_design -pre_placement

# Resets are not yet buffered before placement, so reset pins are left out.
set ends [all_outputs]
foreach pin [all_registers -data_pins] {
  if {[lsearch {RESET_B SET_B} [get_property $pin lib_pin_name]] < 0} { lappend ends $pin }
}
foreach cell [get_cells -hierarchical -filter "ref_name =~ RM_IHPSG13_*"] {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] { lappend ends $pin }
}

array set unit_ends {}
foreach pin $ends { lappend unit_ends([unit_of_pin [get_full_name $pin]]) $pin }

# Each path search frees the paths of the one before, so every list is read before the next.
set failing_total 0
foreach corner {slow fast} {
  set worst [find_timing_paths -corner $corner -path_delay max -to $ends]
  if {[llength $worst] != 1} { error "no setup path at the $corner corner" }
  set worst_slack [get_property $worst slack]

  set paths [find_timing_paths -corner $corner -path_delay max -to $ends \
    -group_path_count 100000 -endpoint_path_count 1 -slack_max 0]

  puts "== Corner $corner"
  puts [format "Worst setup slack %.3f ns, %d failing endpoints" $worst_slack [llength $paths]]
  incr failing_total [llength $paths]

  array unset fails
  foreach path $paths {
    set unit [unit_of_pin [get_full_name [get_property $path endpoint]]]
    set slack [get_property $path slack]
    if {![info exists fails($unit)]} { set fails($unit) [list 0 $slack] }
    set fails($unit) [list [expr {[lindex $fails($unit) 0] + 1}] \
      [expr {min([lindex $fails($unit) 1], $slack)}]]
  }
  foreach unit [lsort [array names fails]] {
    puts [format "  %-26s %6d failing, worst %.3f ns" $unit {*}$fails($unit)]
  }

  puts "Worst setup slack per unit"
  foreach unit [lsort [array names unit_ends]] {
    set path [find_timing_paths -corner $corner -path_delay max -to $unit_ends($unit)]
    if {[llength $path] == 1} {
      puts [format "  %-26s %8.3f ns" $unit [get_property $path slack]]
    } else {
      puts [format "  %-26s  no path" $unit]
    }
  }

  report_checks -corner $corner -path_delay max -to $ends -format full -digits 3 \
    -fields {fanout}
}

if {$failing_total > 0} {
  puts "Setup timing fails at $failing_total endpoints"
  exit 1
}
