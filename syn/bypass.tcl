# Four-link traversal and setup paths of a row of routers

source $::env(SCRIPTS_DIR)/util.tcl
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/1_synth.odb

set clk_period 2222
set hop_limit 4
set port_east 1
set port_west 3
set pitch $::env(NODE_PITCH)
set layer $::env(LINK_LAYER)

# Take the wire resistance and capacitance per micron of the link layer from the platform
set rc_file [open $::env(PLATFORM_DIR)/setRC.tcl]
set rc_text [read $rc_file]
close $rc_file
if {![regexp "set_layer_rc -layer $layer -resistance (\\S+) -capacitance (\\S+)" $rc_text -> \
  wire_res wire_cap]} {
  puts "bypass: no resistance and capacitance for layer $layer"
  exit 1
}

create_clock -name clk_noc -period $clk_period [get_ports clk_noc]

proc port_bits {name first count} {
  set bits {}
  for {set index $first} {$index < $first + $count} {incr index} {
    lappend bits [get_ports "$name\[$index\]"]
  }
  return $bits
}

# Sum the input pin capacitance that one port bit drives inside the router
proc port_pin_cap {port} {
  set cap 0.0
  foreach pin [get_pins -of_objects [get_nets [get_full_name $port]]] {
    if {[get_property $pin direction] == "input"} {
      set ref [get_property [get_cells -of_objects $pin] ref_name]
      set pin_cap 0.0
      foreach lib_pin [get_lib_pins */$ref/[get_property $pin lib_pin_name]] {
        set pin_cap [expr max($pin_cap, [get_property $lib_pin capacitance])]
      }
      set cap [expr $cap + $pin_cap]
    }
  }
  return $cap
}

proc max_pin_cap {ports} {
  set worst 0.0
  foreach port $ports {
    set worst [expr max($worst, [port_pin_cap $port])]
  }
  return $worst
}

# Elmore delay to a point at distance x on a uniform line of length total with sink caps
proc line_delay {x total sinks} {
  global wire_res wire_cap
  set delay [expr $wire_res * $wire_cap * ($x * $total - $x * $x / 2.0)]
  foreach {position cap} $sinks {
    set delay [expr $delay + $wire_res * min($x, $position) * $cap]
  }
  return $delay
}

# Return the worst delay of a path with zero external delays, setup included at a flop
proc worst_delay {args} {
  global clk_period
  set paths [find_timing_paths {*}$args -path_delay max -group_path_count 1]
  if {[llength $paths] == 0} {
    return {}
  }
  set path [lindex $paths 0]
  set delay [expr $clk_period - [get_property $path slack]]
  return [list $delay [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

# Find the link ports of the eastbound row
set link_w [expr [llength [get_ports link_rtr_flit*]] / 5]
set ssr_w [expr [llength [get_ports rtr_link_ssr*]] / 4]
set flit_out [port_bits rtr_link_flit [expr $port_east * $link_w] $link_w]
set flit_in [port_bits link_rtr_flit [expr $port_west * $link_w] $link_w]
set ssr_out [port_bits rtr_link_ssr [expr $port_east * $ssr_w] $ssr_w]

# Load each flit link with one pitch of wire and the receiving router's pins
set flit_pin_cap [max_pin_cap $flit_in]
set flit_wire [line_delay $pitch $pitch [list $pitch $flit_pin_cap]]
set flit_load [expr $wire_cap * $pitch + $flit_pin_cap]

# The setup request wire runs the hop limit of pitches. Model it as repeated at every router,
# because an unbuffered line of that length would be slower than the cycle, and leave the
# repeater delay out, so the setup figures are a lower bound.
set ssr_in_all {}
for {set distance 1} {$distance <= $hop_limit} {incr distance} {
  set first [expr (($port_west * $hop_limit) + $distance - 1) * $ssr_w]
  set ssr_in($distance) [port_bits link_rtr_ssr $first $ssr_w]
  set ssr_in_all [concat $ssr_in_all $ssr_in($distance)]
}
set ssr_pin_cap [max_pin_cap $ssr_in_all]
set ssr_segment [line_delay $pitch $pitch [list $pitch $ssr_pin_cap]]
set ssr_load [expr $wire_cap * $pitch + $ssr_pin_cap]

# Apply zero external delays, the wire loads and the slew at the far end of a wire
set_input_delay 0 -clock clk_noc [all_inputs]
set_output_delay 0 -clock clk_noc [all_outputs]
set_false_path -from [get_ports rst_noc_n]
set_load $flit_load $flit_out
set_load $ssr_load $ssr_out
set_input_transition [expr 2.197 * $flit_wire] $flit_in
set_input_transition [expr 2.197 * $ssr_segment] $ssr_in_all

puts [format "bypass: pitch %.1f um on %s, r %.4g kohm/um, c %.4g fF/um" $pitch $layer \
  $wire_res $wire_cap]
puts [format "bypass: flit wire %.1f ps per link, load %.1f fF, receiver %.2f fF" $flit_wire \
  $flit_load $flit_pin_cap]

# Measure the traversal pieces
set launch [worst_delay -from [all_registers -clock_pins] -to $flit_out]
set through [worst_delay -from $flit_in -to $flit_out]
set capture [worst_delay -from $flit_in -to [all_registers -data_pins]]
foreach {name piece} [list launch $launch feedthrough $through capture $capture] {
  if {$piece == {}} {
    puts "bypass: no $name path, the router has no bypass"
    exit 1
  }
  puts [format "bypass: %-11s %6.0f ps  %s -> %s" $name {*}$piece]
}
set total [expr [lindex $launch 0] + 4 * $flit_wire + 3 * [lindex $through 0] + \
  [lindex $capture 0]]
puts [format "bypass: four-link traversal %.0f ps = launch + 4 x %.0f wire + 3 x feedthrough +\
  capture, slack %.0f ps" $total $flit_wire [expr $clk_period - $total]]

# Measure the setup path to every distance
set ssr_launch [worst_delay -from [all_registers -clock_pins] -to $ssr_out]
puts [format "bypass: setup launch %6.0f ps  %s -> %s" {*}$ssr_launch]
for {set distance 1} {$distance <= $hop_limit} {incr distance} {
  set wire [expr $distance * $ssr_segment]
  set arrive [worst_delay -from $ssr_in($distance) -to [all_registers -data_pins]]
  set total [expr [lindex $ssr_launch 0] + $wire + [lindex $arrive 0]]
  puts [format "bypass: setup over %d links %.0f ps = launch + %.0f wire + %.0f arbitration\
    (%s -> %s), slack %.0f ps" $distance $total $wire [lindex $arrive 0] [lindex $arrive 1] \
    [lindex $arrive 2] [expr $clk_period - $total]]
}
