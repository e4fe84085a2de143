# Layout block constraints

set network_period 2222
set tile_period 3333
set hold_margin 20
set setup_uncertainty 100
set hold_uncertainty 50

# Create the clocks that the block has. The clock crossing takes the tile clock on its manager
# side and the network clock on its subordinate side, as in an initiator node.
set network_ports [get_ports -quiet {clk_noc clk sub_clk}]
set tile_ports [get_ports -quiet {tile_clk mgr_clk}]

# The port fence runs on the tile clock of its subordinate in the default build, and is laid out
# on that clock
if {$::env(DESIGN_NICKNAME) eq "port_fence"} {
  set tile_ports $network_ports
  set network_ports {}
}
if {[llength $network_ports] > 0} {
  create_clock -name clk_noc -period $network_period $network_ports
}
if {[llength $tile_ports] > 0} {
  create_clock -name tile_clk -period $tile_period $tile_ports
}

# Bound every path between the two clocks by one period of the faster clock without clock
# latency. These are the Gray pointer and phase flops into their synchronizers and the FIFO
# storage into the pop side, as in the node constraints. Hold has no edge to check against.
if {[llength $network_ports] > 0 && [llength $tile_ports] > 0} {
  foreach {launch capture} {clk_noc tile_clk tile_clk clk_noc} {
    set_max_delay -ignore_clock_latency $network_period -from [get_clocks $launch] \
      -to [get_clocks $capture]
    set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
  }
}

# Budgets as a fraction of the cycle, the arrival of an input and the output delay of an
# output. The first pattern that matches the bus name of a port sets its budget. Ports on a
# block boundary of the mesh keep the budgets of the block constraints, with a link allowance of
# 5 percent and a register block allowance of 10 percent. A port between two units of one block
# takes its measured budget from the fragment of the block under budget/, and without one gets
# half the cycle on each side, or 5 percent for a flop output of the neighbouring unit (suffix
# _q), which is its clock-to-output delay and a short wire.
set input_budgets {
  router_x*          clk_noc  0.00
  router_y*          clk_noc  0.00
  node_id*           clk_noc  0.00
  link_rtr_flit*     clk_noc  0.35
  rtr_node_flit*     clk_noc  0.35
  link_rtr_credit*   clk_noc  0.15
  link_rtr_token*    clk_noc  0.15
  rtr_node_credit*   clk_noc  0.15
  link_rtr_hint*     clk_noc  0.35
  link_rtr_ssr*      clk_noc  0.45
  regs_*             clk_noc  0.20
  ni_regs_*          clk_noc  0.60
  tgt_regs_*         clk_noc  0.60
  apb_regs_*         clk_noc  0.40
  mgr_*              tile_clk 0.40
  rst_*              clk_noc  0.20
  *_q                clk_noc  unit
  *                  clk_noc  unit
}
set output_budgets {
  rtr_link_flit*     clk_noc  0.70
  node_rtr_flit*     clk_noc  0.70
  rtr_link_credit*   clk_noc  0.90
  rtr_link_token*    clk_noc  0.90
  node_rtr_credit*   clk_noc  0.90
  rtr_link_hint*     clk_noc  0.85
  rtr_link_ssr*      clk_noc  0.75
  regs_apb_*         clk_noc  0.40
  irq_error          clk_noc  0.40
  regs_*             clk_noc  0.90
  ni_regs_*          clk_noc  0.50
  tgt_regs_*         clk_noc  0.50
  mgr_*              tile_clk 0.40
  *                  clk_noc  unit
}
# The subordinate side of the port fence takes the tile budget of the node constraints, 40
# percent of the cycle. The fence request is the last flop of its synchronizer and gets the
# budget of a flop output. The other ports face the target crossing, which the budget
# measurement does not time, and get the default half cycle.
if {$::env(DESIGN_NICKNAME) eq "port_fence"} {
  set input_budgets {sub_* tile_clk 0.40 rst_* tile_clk 0.20 fence_request tile_clk unit
    * tile_clk unit}
  set unit_fraction(fence_request,input) 0.05
  set output_budgets {sub_* tile_clk 0.40 * tile_clk unit}
}
set unit_fraction(*_q,input) 0.05
set unit_fraction(*,input) 0.50
set unit_fraction(*,output) 0.50

# Settings that a node passes from its register block inputs to a unit unchanged get the register
# block budget of the node constraints, 20 percent of the cycle. The budget measurement leaves out
# every net that reaches a node port, so without this row they would get the default half cycle.
set register_inputs {class_threshold fw_cfg tenant}
set register_fraction 0.20

# Take 50 ps off the delay of every unit port, measured or default. Both layouts of a path between
# two units take the setup uncertainty out of their checks, and the two allowances give one of
# them back. The port buffers of a unit layout alone and the offset of its clock tree from the
# reference register come out of the launch allowance of the budgets and the margin of their
# factor.
set unit_allowance 50

# Read the measured budgets of the unit ports, written by budget.tcl
set unit_budgets {}
set unit_held {}
set budget_file [file join [file dirname $::env(SDC_FILE)] budget $::env(DESIGN_NICKNAME).sdc]
if {[file exists $budget_file]} {
  source $budget_file
} else {
  puts "constraint: no measured budgets for $::env(DESIGN_NICKNAME)"
}
# Expand the bit ranges of a fragment (name[first:last]) into port bits
proc expand_ranges {ranges} {
  set names {}
  foreach range $ranges {
    if {[regexp {^(.*)\[([0-9]+):([0-9]+)\]$} $range -> bus first last]} {
      for {set index $first} {$index <= $last} {incr index} {
        lappend names "$bus\[$index\]"
      }
    } else {
      lappend names $range
    }
  }
  return $names
}

set measured_budgets [dict create]
foreach {direction delay ranges} $unit_budgets {
  foreach port_name [expand_ranges $ranges] {
    dict set measured_budgets $direction $port_name $delay
  }
}

proc clock_period {clock_name} {
  return [get_property [get_clocks $clock_name] period]
}

# Sort ports into the rows of a budget table by the name of their bus. A unit port takes its
# measured delay in ps, or else the fraction of its row.
proc sort_ports {ports budgets direction} {
  global measured_budgets unit_fraction unit_counts unit_defaults register_inputs register_fraction
  set groups [dict create]
  foreach port $ports {
    set port_name [get_name $port]
    regsub {\[[0-9]+\]$} $port_name {} name
    foreach {pattern clock_name fraction} $budgets {
      if {![string match $pattern $name]} {
        continue
      }
      if {$fraction ne "unit"} {
        dict lappend groups [list $clock_name fraction $fraction] $port
      } elseif {[dict exists $measured_budgets $direction $port_name]} {
        dict lappend groups [list $clock_name ps [dict get $measured_budgets $direction $port_name]] \
          $port
        dict incr unit_counts measured
      } elseif {$direction eq "input" && [lsearch -exact $register_inputs $name] >= 0} {
        dict lappend groups [list $clock_name fraction $register_fraction] $port
      } else {
        dict lappend groups [list $clock_name unit $unit_fraction($pattern,$direction)] $port
        dict incr unit_counts default
        dict set unit_defaults $name 1
      }
      break
    }
  }
  return $groups
}

proc budget_delay {clock_name kind value} {
  global unit_allowance
  switch $kind {
    ps {
      return [expr {max($value - $unit_allowance, 0)}]
    }
    unit {
      return [expr {max([clock_period $clock_name] * $value - $unit_allowance, 0)}]
    }
  }
  return [expr {[clock_period $clock_name] * $value}]
}

# Leave the clock ports out of the data ports
set clock_ports [concat $network_ports $tile_ports]
set data_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact $clock_ports $port] < 0} {
    lappend data_inputs $port
  }
}

# Time every port against the clock pin of one register of its clock. Once the clock tree is
# built, the unit on the other side of a port is taken to launch and capture with the same tree
# latency as this block, where a port timed against the clock source would see every flop of
# the block late by its own tree and need a hold buffer on every input.
proc reference_args {clock_name} {
  set pins [all_registers -clock $clock_name -clock_pins -edge_triggered]
  if {[llength $pins] == 0} {
    return {}
  }
  return [list -reference_pin [lindex $pins 0]]
}

# Apply the input budgets. Tie-offs arrive with the clock edge and get no hold margin.
set unit_counts [dict create measured 0 default 0]
set unit_defaults [dict create]
dict for {key ports} [sort_ports $data_inputs $input_budgets input] {
  lassign $key clock_name kind value
  set max_delay [budget_delay $clock_name $kind $value]
  set min_delay [expr {$kind eq "fraction" && $value == 0 ? 0 : $hold_margin}]
  set reference [reference_args $clock_name]
  set_input_delay -max $max_delay -clock $clock_name {*}$reference $ports
  set_input_delay -min $min_delay -clock $clock_name {*}$reference $ports
}

# Hold the inputs that another layout unit drives for the hold margin and the hold uncertainty.
# The hold check of that unit keeps its output for both after the edge, so a path between two
# units pays the uncertainty once. An input from logic that no unit layout holds keeps the hold
# margin alone.
set held_inputs [get_ports -quiet [expand_ranges $unit_held]]
if {[llength $held_inputs] > 0} {
  set_input_delay -min [expr {$hold_margin + $hold_uncertainty}] -clock clk_noc \
    {*}[reference_args clk_noc] $held_inputs
}

# Apply the output budgets
dict for {key ports} [sort_ports [all_outputs] $output_budgets output] {
  lassign $key clock_name kind value
  set reference [reference_args $clock_name]
  set_output_delay -max [budget_delay $clock_name $kind $value] -clock $clock_name \
    {*}$reference $ports
  set_output_delay -min [expr {-$hold_margin}] -clock $clock_name {*}$reference $ports
}
puts "constraint: [dict get $unit_counts measured] unit ports with measured budgets,\
  [dict get $unit_counts default] with the default fractions ([lsort [dict keys $unit_defaults]]),\
  each less $unit_allowance ps, [llength $held_inputs] held by another unit"

# A bypassed flit crosses the router inputs on its way to a later link, so the flit-to-flit path
# takes a feedthrough budget of 10 percent of the cycle instead of a full cycle less both link
# budgets.
set flit_inputs [get_ports -quiet link_rtr_flit*]
set flit_outputs [get_ports -quiet rtr_link_flit*]
if {[llength $flit_inputs] > 0 && [llength $flit_outputs] > 0} {
  set_max_delay [expr {$network_period * (0.35 + 0.10 + 0.70)}] \
    -from $flit_inputs -to $flit_outputs
}

# The clock crossing releases both of its resets through its own synchronizers, so its reset
# ports are raw and only the synchronizer outputs are timed. Every other block gets its resets
# from one flop on the network clock (the rst_ row above) and times their release as recovery
# and removal.
set raw_resets [get_ports -quiet {mgr_rst_n sub_rst_n}]
if {[llength $raw_resets] > 0} {
  set_false_path -from $raw_resets
}

# Take the skew and jitter of the clock budget out of every check. Hold sees the skew alone,
# because its launch and capture edges are the same edge.
set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]
