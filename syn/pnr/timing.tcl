# Routed block timing and size

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Read the extracted parasitics and time on the built clock tree
set spef_file $::env(RESULTS_DIR)/6_final.spef
if {![file exists $spef_file]} {
  puts "pnr: error no parasitics in $spef_file"
  exit 1
}
read_spef $spef_file
set_propagated_clock [all_clocks]

# Time the release of every reset
set sta_recovery_removal_checks_enabled 1
source [file join [file dirname [info script]] .. checks.tcl]

set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]

# Count cells and area without fill, decap, tap and end cap cells
set cell_count 0
set macro_count 0
set cell_area 0.0
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP} || [string match ENDCAP* [$master getType]]} {
    continue
  }
  incr cell_count
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]}]
  if {[$master isBlock]} {
    incr macro_count
    lappend macros $inst
  }
}
set cell_area [expr {$cell_area / ($microns * $microns)}]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / ($microns * $microns)}]
puts [format "pnr: cells %d macros %d area %.1f core %.1f utilization %.1f" \
  $cell_count $macro_count $cell_area $core_area [expr {100.0 * $cell_area / $core_area}]]

# Count signal nets with two or more terminals and no routed wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "pnr: unrouted net [$net getName]"
  }
}
puts "pnr: unrouted $unrouted"

# Report the worst path of a check, with its end points
proc report_worst {label scene min_max args} {
  set ends [find_timing_paths -path_delay $min_max -scenes $scene -group_path_count 1 \
    -endpoint_path_count 1 -sort_by_slack {*}$args]
  if {[llength $ends] == 0} {
    puts "pnr: $label $scene none"
    return
  }
  set worst [lindex $ends 0]
  puts [format "pnr: %s %s %.1f %s %s" $label $scene \
    [expr {[get_property $worst slack]}] \
    [get_full_name [get_property $worst startpoint]] \
    [get_full_name [get_property $worst endpoint]]]
}

# Report setup and hold per corner and clock
foreach scene {WC BC} {
  foreach clock [all_clocks] {
    set clock_name [get_name $clock]
    report_worst "setup $clock_name" $scene max -to $clock
    report_worst "hold $clock_name" $scene min -to $clock
  }
}

# Report the reset release, the clock crossing and the uncertainty per corner
foreach scene {WC BC} {
  report_uncertainty pnr: $scene
  report_reset_release pnr: $scene
  report_crossings pnr: $scene
}

# Report the macro pins of the RAM wrappers
foreach inst $macros {
  set cell [get_cells [$inst getName]]
  set inputs [get_pins -of_objects $cell -filter "direction == input"]
  set outputs [get_pins -of_objects $cell -filter "direction == output"]
  set location [$inst getLocation]
  puts [format "pnr: macro %s %s at %.2f %.2f %s" [$inst getName] [[$inst getMaster] getName] \
    [expr {double([lindex $location 0]) / $microns}] \
    [expr {double([lindex $location 1]) / $microns}] [$inst getPlacementStatus]]
  foreach scene {WC BC} {
    report_worst "macro_in setup [$inst getName]" $scene max -to $inputs
    report_worst "macro_in hold [$inst getName]" $scene min -to $inputs
    report_worst "macro_out setup [$inst getName]" $scene max -from $outputs
    report_worst "macro_out hold [$inst getName]" $scene min -from $outputs
  }
}

# Keep the full worst paths in the log
foreach scene {WC BC} {
  report_checks -path_delay max -scenes $scene -group_path_count 1 -format full_clock_expanded
  report_checks -path_delay min -scenes $scene -group_path_count 1 -format full_clock_expanded
}
puts "pnr: done"
