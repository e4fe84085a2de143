# Router block constraints

current_design wp_router

set clk_period 2222
create_clock -name clk_noc -period $clk_period [get_ports clk_noc]

set hop_limit 4
set port_local 4
set link_wire [expr $clk_period * 0.05]
set global_wire [expr $clk_period * 0.10]
set hold_margin 20

# Estimated delays of the link paths at the slow corner (router design, Timing): the launch
# through the crossbar, bypass multiplexer and link buffer, one link wire of the node pitch, the
# bypass multiplexer and buffer of a router passed, the setup request driver, one pitch of
# setup request wire and its repeater, and the margin added to every arrival
set flit_launch 505
set flit_link 181
set flit_pass 120
set ssr_launch 260
set ssr_link 178
set ssr_repeat 50
set arrival_margin 50

# Load each mesh flit output with one node pitch of M6 wire and the pins of the next router, and
# give each mesh flit input the slew at the far end of that wire, both at the pitch of 384 um
# that the estimates assume
set link_load 74
set link_slew [expr 2.2 * $flit_link]

proc constrain_inputs {ports max_delay min_delay args} {
  set_input_delay -max $max_delay -clock clk_noc {*}$args $ports
  set_input_delay -min $min_delay -clock clk_noc {*}$args $ports
}

proc constrain_outputs {ports max_delay min_delay} {
  set_output_delay -max $max_delay -clock clk_noc $ports
  set_output_delay -min [expr -$min_delay] -clock clk_noc $ports
}

proc port_bits {name first count} {
  set bits {}
  for {set index $first} {$index < $first + $count} {incr index} {
    lappend bits [get_ports "$name\[$index\]"]
  }
  return $bits
}

# Split the flit ports into the mesh links and the node link
set link_width [expr [llength [get_ports link_rtr_flit*]] / 5]
set mesh_flit_in [port_bits link_rtr_flit 0 [expr $port_local * $link_width]]
set mesh_flit_out [port_bits rtr_link_flit 0 [expr $port_local * $link_width]]
set node_flit_in [port_bits link_rtr_flit [expr $port_local * $link_width] $link_width]
set node_flit_out [port_bits rtr_link_flit [expr $port_local * $link_width] $link_width]

# A mesh flit leaves by the arrival at the next router less one wire, and arrives from distance d
# by the launch, d wires and d - 1 routers passed, plus the margin. Every distance has its own
# virtual clock, so the capture of a flit from each distance is timed and reported on its own.
set flit_out [expr $clk_period - ($flit_launch + $arrival_margin)]
constrain_outputs $mesh_flit_out $flit_out $hold_margin
set_load $link_load $mesh_flit_out
set_input_transition $link_slew $mesh_flit_in
for {set distance 1} {$distance <= $hop_limit} {incr distance} {
  set flit_in($distance) [expr $flit_launch + $distance * $flit_link + \
    ($distance - 1) * $flit_pass + $arrival_margin]
  create_clock -name link_flit_$distance -period $clk_period
  set_input_delay -max $flit_in($distance) -clock link_flit_$distance -add_delay $mesh_flit_in
  set_input_delay -min $hold_margin -clock link_flit_$distance -add_delay $mesh_flit_in
}

# A passing flit crosses the bypass multiplexer and the link buffer. These paths get the
# feedthrough budget in place of the budgets of the two links, which leave no time for them,
# and the budget counts from the arrival at the input to the departure at the output.
set feedthrough [expr $flit_pass + $arrival_margin]
for {set distance 1} {$distance < $hop_limit} {incr distance} {
  set_max_delay [expr $flit_in($distance) + $feedthrough + $flit_out] \
    -from [get_clocks link_flit_$distance] -to $mesh_flit_out
}

# A flit that has crossed the hop limit of links stops here and is never passed on
set_false_path -from [get_clocks link_flit_$hop_limit] -to $mesh_flit_out

# The node link keeps the node budgets, 30 percent out and one link wire later in
constrain_inputs $node_flit_in [expr $clk_period * 0.30 + $link_wire] $hold_margin
constrain_outputs $node_flit_out [expr $clk_period * 0.70] $hold_margin

# A setup request leaves by 25 percent of the cycle and arrives from distance d by the driver,
# d pitches of wire and d - 1 repeaters, plus the margin. Requests of each distance have their
# own ports. The arrivals assume requests driven from the setup request register (260 ps), and
# the output budget stays wider while qualification still drives them.
set ssr_width [expr [llength [get_ports link_rtr_ssr*]] / (4 * $hop_limit)]
constrain_outputs [get_ports rtr_link_ssr*] [expr $clk_period * 0.75] $hold_margin
for {set distance 1} {$distance <= $hop_limit} {incr distance} {
  set ssr_in [expr $ssr_launch + $distance * $ssr_link + ($distance - 1) * $ssr_repeat + \
    $arrival_margin]
  for {set dir 0} {$dir < 4} {incr dir} {
    set first [expr ($dir * $hop_limit + $distance - 1) * $ssr_width]
    constrain_inputs [port_bits link_rtr_ssr $first $ssr_width] $ssr_in $hold_margin
  }
}

# Hints leave the candidate register by 15 percent and may cross the hop limit of links
constrain_outputs [get_ports rtr_link_hint*] [expr $clk_period * 0.85] $hold_margin
constrain_inputs [get_ports link_rtr_hint*] [expr $clk_period * 0.15 + 4 * $link_wire] \
  $hold_margin

# Credits and landing tokens leave flops by 10 percent and arrive by 17 percent, above their
# estimated arrival of 348 ps. Qualification in the setup cycle waits for them.
constrain_outputs [get_ports {rtr_link_credit* rtr_link_token*}] [expr $clk_period * 0.90] \
  $hold_margin
constrain_inputs [get_ports {link_rtr_credit* link_rtr_token*}] [expr $clk_period * 0.17] \
  $hold_margin

# Settings come from register block flops across the die
constrain_inputs [get_ports regs_rtr_cfg*] [expr $clk_period * 0.10 + $global_wire] $hold_margin

# The coordinates are tied off at the mesh, so they are valid from the start of the cycle
constrain_inputs [get_ports {router_x* router_y*}] 0 0

# The reset port is driven by one flop on the network clock in the top level and crosses the die
# like the settings. It clears the router's reset stage, and the release of that flop is timed
# as recovery and removal on every flop of the router.
constrain_inputs [get_ports rst_noc_n] [expr $clk_period * 0.10 + $global_wire] $hold_margin

# Take the skew and jitter of the clock budget out of every check. Hold sees the skew alone,
# because its launch and capture edges are the same edge.
set_clock_uncertainty -setup 100 [all_clocks]
set_clock_uncertainty -hold 50 [all_clocks]
