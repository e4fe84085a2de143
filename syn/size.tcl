# Block timing with sized gates

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Time the release of every reset
set sta_recovery_removal_checks_enabled 1

# Keep the link drivers of the RTL as they are, one fixed buffer per link bit, so the repair
# neither resizes nor removes them
set link_drivers [get_cells -hierarchical -quiet *u_link_driver]
if {[llength $link_drivers] > 0} {
  puts "size: [llength $link_drivers] link drivers kept"
  set_dont_touch $link_drivers
}

# Repair slew, capacitance and fanout
puts "size: $::env(DESIGN_NICKNAME) repair without placement or wires"
repair_design_helper

# Size the failing paths. Stop after 2,000 iterations to bound the run time of a block with
# hundreds of failing endpoints, which gains no worst slack after the first few hundred.
repair_timing_helper -setup -skip_last_gasp -max_iterations 2000

# Report as for the synthesized netlist
source [file join [file dirname [info script]] sta.tcl]
