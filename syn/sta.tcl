# Block timing at the slow corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Time the release of every reset
set sta_recovery_removal_checks_enabled 1
source [file join [file dirname [info script]] checks.tcl]

# Report the worst setup path of every clock
puts "sta: $::env(DESIGN_NICKNAME) worst setup path per clock"
report_checks -path_delay max -group_path_count 1 -fields {fanout cap} -digits 0

# Report the worst path between flops of every clock
puts "sta: $::env(DESIGN_NICKNAME) worst setup path between flops"
report_checks -path_delay max -from [all_registers] -to [all_registers] -group_path_count 1 \
  -digits 0

# Report the worst setup endpoints and the worst hold path
puts "sta: $::env(DESIGN_NICKNAME) worst setup endpoints"
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end -digits 0
puts "sta: $::env(DESIGN_NICKNAME) worst hold path"
report_checks -path_delay min -digits 0

# Report the enables of the clock gates, which only the router's input buffers have
set gate_enables [get_pins -quiet -hierarchical */ENA]
if {[llength $gate_enables] > 0} {
  puts "sta: $::env(DESIGN_NICKNAME) clock gate enable checks"
  report_checks -path_delay max -to $gate_enables -format end -digits 0
  report_checks -path_delay min -to $gate_enables -format end -digits 0
}

# Report the worst path of each group of router link ports, which the endpoint list above can
# leave out
proc report_link_group {name args} {
  set paths [find_timing_paths {*}$args -path_delay max -group_path_count 1]
  if {[llength $paths] == 0} {
    puts [format "sta: link %-28s no path" $name]
    return
  }
  set path [lindex $paths 0]
  puts [format "sta: link %-28s slack %5.0f ps  %s -> %s" $name [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}

if {[llength [get_clocks -quiet link_flit_*]] > 0} {
  puts "sta: $::env(DESIGN_NICKNAME) link paths"
  set link_width [expr [llength [get_ports link_rtr_flit*]] / 5]
  set mesh_flit_out {}
  for {set index 0} {$index < 4 * $link_width} {incr index} {
    lappend mesh_flit_out [get_ports "rtr_link_flit\[$index\]"]
  }
  report_link_group "flit launch" -from [all_registers -clock_pins] -to $mesh_flit_out
  foreach clock [get_clocks link_flit_*] {
    set distance [string range [get_name $clock] end end]
    report_link_group "flit feedthrough, distance $distance" -from $clock -to $mesh_flit_out
    report_link_group "flit capture, distance $distance" -from $clock -to [all_registers -data_pins]
  }
  report_link_group "setup request output" -to [get_ports rtr_link_ssr*]
  report_link_group "setup request input" -from [get_ports link_rtr_ssr*]
  report_link_group "hint output" -to [get_ports rtr_link_hint*]
  report_link_group "hint input" -from [get_ports link_rtr_hint*]
  report_link_group "credit and token input" -from [get_ports {link_rtr_credit* link_rtr_token*}]
  report_link_group "credit and token output" -to [get_ports {rtr_link_credit* rtr_link_token*}]
}

# Report the reset release, the clock crossing and the uncertainty of the slacks
puts "sta: $::env(DESIGN_NICKNAME) worst recovery and removal paths"
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] > 0} {
  report_checks -path_delay max -to $reset_pins -fields {fanout cap} -digits 0
  report_checks -path_delay min -to $reset_pins -digits 0
}
report_reset_release "sta: $::env(DESIGN_NICKNAME)" {}
report_crossings "sta: $::env(DESIGN_NICKNAME)" {}
report_uncertainty "sta: $::env(DESIGN_NICKNAME)" {}

puts "sta: $::env(DESIGN_NICKNAME) worst setup slack"
report_worst_slack -max -digits 0
