# Unit port budgets from block netlists

set network_period 2222

# Round every delay up to 10 ps, which costs a path at most 20 ps and keeps the fragments short
set budget_grid 10

# Layout blocks of syn/pnr/config.mk, the block netlists that hold them, and the module
# instances that they stand for, matched on the module name that synthesis gives each instance.
# The target interface units are laid out with the parameters of an HBM node.
set block_instances {
  router_input  wp_router       {wp_router_input$*}
  router_alloc  wp_router       {wp_router_alloc$*}
  router_setup  wp_router       {wp_router_setup$*}
  router_bypass wp_router       {wp_router_bypass$*}
  router_credit wp_router       {wp_router_credit$*}
  router_xbar   wp_router       {wp_router_xbar$*}
  ini_rd_table  wp_node_*       {wp_ni_rob_rd_table$*}
  ini_rd_chunk  wp_node_*       {wp_ni_rob_rd_chunk$*}
  ini_slots     wp_node_*       {wp_ni_rob_slots$*}
  ini_wr_table  wp_node_*       {wp_ni_rob_wr_table$*}
  ini_wbuf      wp_node_*       {wp_ni_init_wbuf$*}
  ini_inject    wp_node_*       {wp_ni_init_inject$*}
  ini_qos       wp_node_*       {wp_qos_reg$*}
  ini_rsp       wp_node_*       {wp_ni_rob_rsp$*}
  ini_rpath     wp_node_*       {wp_ni_rob_rpath$*}
  ini_stat      wp_node_*       {wp_ni_init_stat$*}
  rob_ram       wp_node_*       {wp_ram_1r1w$*.u_ni_init.data_ram_i}
  tgt_intake    wp_node_hbm     {wp_ni_targ_intake$*}
  tgt_issue     wp_node_hbm     {wp_ni_targ_issue$*}
  tgt_wgen      wp_node_hbm     {wp_ni_targ_wgen$*}
  tgt_rd_table  wp_node_hbm     {wp_ni_targ_table$*.u_rd_table}
  tgt_wr_table  wp_node_hbm     {wp_ni_targ_table$*.u_wr_table}
  tgt_rdata     wp_node_hbm     {wp_ni_targ_rdata$*}
  tgt_inject    wp_node_hbm     {wp_ni_targ_inject$*}
  node_inject   wp_node_*       {wp_node_inject$*}
  node_eject    wp_node_*       {wp_node_eject$*}
  cdc           wp_node_*       {wp_axi_cdc$*.g_ini_wide.*}
  dwc           wp_node_*       {wp_axi_dwc$*}
}

# Clocks and resets keep their own constraints
proc budgeted_port {name} {
  return [expr {![regexp {^(clk|rst_|.*_clk$|.*_rst_n$|.*_rst_sync_n$)} $name]}]
}

# Find the leaf cell output that drives the net of a hierarchical pin, across the hierarchy.
# OpenSTA keeps no arrival or slack on a hierarchical pin, so both are read at this driver.
# A net that reaches a port of the block has none, because it keeps the block budgets.
proc leaf_driver {pin} {
  set net [get_nets -quiet -of_objects $pin]
  if {$net eq ""} {
    return {}
  }
  set driver {}
  set iterator [$net connected_pin_iterator]
  while {[$iterator has_next]} {
    set other [$iterator next]
    if {[$other is_top_level_port]} {
      set driver {}
      break
    }
    if {[$other is_leaf] && [get_property $other direction] eq "output"} {
      set driver $other
    }
  }
  $iterator finish
  return $driver
}

# Tell whether a leaf cell lies inside a layout unit, whose own layout then checks the hold of
# its output
proc unit_driver {units driver} {
  foreach unit $units {
    if {[string first "[get_full_name [lindex $unit 0]]/" $driver] == 0} {
      return 1
    }
  }
  return 0
}

# Write one row per timed unit pin of one block netlist: block, pin, direction, latest
# arrival, worst slack, netlist, driver, whether the driver lies outside the unit, the unit
# instance, and whether the driver of an input lies in another layout unit
proc measure {} {
  global block_instances
  set design $::env(BUDGET_DESIGN)
  puts "budget: $design reading the netlist"
  foreach library $::env(BUDGET_LIBS) {
    read_liberty $library
  }
  read_verilog $::env(BUDGET_NETLIST)
  link_design $::env(BUDGET_TOP)
  read_sdc $::env(BUDGET_SDC)
  set ::sta_recovery_removal_checks_enabled 0

  # Measure against the whole cycle, which the budgets divide between the units. The layout of
  # each unit takes the clock uncertainty out of its own checks.
  set_clock_uncertainty 0 [all_clocks]
  puts "budget: $design worst setup slack [format %.1f [worst_slack -max]] ps"

  # Find the instances of the layout units
  set units {}
  foreach cell [get_cells -hierarchical -filter "is_hierarchical == 1" *] {
    set module [string map {\\ {}} [get_property $cell ref_name]]
    foreach {name netlists pattern} $block_instances {
      if {[string match $netlists $design] && [string match $pattern $module]} {
        lappend units [list $cell $name]
        break
      }
    }
  }

  set table [open $::env(BUDGET_TABLE) w]
  set rows 0
  foreach unit $units {
    lassign $unit cell block

    set prefix "[get_full_name $cell]/"
    set measured 0
    foreach pin [get_pins -of_objects $cell] {
      if {![budgeted_port [get_name $pin]] || [set driver [leaf_driver $pin]] eq ""} {
        continue
      }
      set arrivals [lsearch -all -inline -not -exact [list \
        [get_property $driver arrival_max_rise] [get_property $driver arrival_max_fall]] -INF]
      set slack [get_property $driver slack_max]
      if {$arrivals eq "" || $slack eq "INF"} {
        continue
      }
      set direction [get_property $pin direction]
      set feedthrough [expr {$direction eq "output" && \
        [string first $prefix [get_full_name $driver]] != 0}]
      set launched [expr {$direction eq "input" && [unit_driver $units [get_full_name $driver]]}]
      puts $table [format "%s %s %s %.2f %.2f %s %s %d %s %d" $block [get_name $pin] $direction \
        [tcl::mathfunc::max {*}$arrivals] $slack $design [get_full_name $driver] $feedthrough \
        [get_full_name $cell] $launched]
      incr measured
    }
    puts "budget: $design $block [get_full_name $cell] $measured pins"
    incr rows $measured
  }
  close $table
  puts "budget: $design $rows pins written to $::env(BUDGET_TABLE)"
}

# Give the launching side of every port a fixed launch allowance, and scale its arrival by one
# factor per netlist, the period less that allowance over the delay of its worst path through a
# unit port. A flop that drives a unit port takes little more than its clock-to-output delay in
# the netlist, while its layout adds the load of the port, an output buffer and the offset of its
# clock tree, which a share in proportion to the arrival alone would not leave room for. Inside a
# unit the allowance cancels, so a unit gets its own delay on every path times the factor. While
# the worst slack is at least the allowance, every port keeps at least the delay behind it. A
# factor per net would not add up along a path through a unit whose input and output lie on
# paths of different slack.
set launch_allowance 100

proc scale_factor {worst_slack} {
  global network_period launch_allowance
  return [expr {double($network_period - $launch_allowance) / ($network_period - $worst_slack)}]
}

proc port_budget {arrival worst_slack} {
  global network_period launch_allowance
  return [expr {min($launch_allowance + max($arrival, 0.0) * [scale_factor $worst_slack], \
    $network_period)}]
}

# Write the bits of each bus as ranges of consecutive indices (name[first:last])
proc bit_ranges {ports} {
  set indices [dict create]
  foreach port $ports {
    if {[regexp {^(.*)\[([0-9]+)\]$} $port -> bus index]} {
      dict lappend indices $bus $index
    } else {
      dict set indices $port {}
    }
  }
  set ranges {}
  foreach bus [lsort -dictionary [dict keys $indices]] {
    set bits [lsort -integer [dict get $indices $bus]]
    if {$bits eq ""} {
      lappend ranges $bus
      continue
    }
    set first [set last [lindex $bits 0]]
    foreach index [concat [lrange $bits 1 end] end] {
      if {$index ne "end" && $index == $last + 1} {
        set last $index
        continue
      }
      lappend ranges [expr {$first == $last ? "$bus\[$first\]" : "$bus\[$first:$last\]"}]
      set first [set last $index]
    }
  }
  return $ranges
}

# Merge the tables of every netlist and write one fragment per block
proc write_fragments {} {
  global network_period budget_grid block_instances launch_allowance

  # Read the rows and find the worst slack of each netlist
  set rows {}
  foreach path $::env(BUDGET_TABLES) {
    set input [open $path r]
    while {[gets $input line] >= 0} {
      lappend rows $line
    }
    close $input
  }
  set worst_slack [dict create]
  foreach line $rows {
    lassign $line block port direction arrival slack design
    if {![dict exists $worst_slack $design] || $slack < [dict get $worst_slack $design]} {
      dict set worst_slack $design $slack
    }
  }
  dict for {design slack} $worst_slack {
    puts [format "budget: %s worst slack through a unit port %.1f ps, factor %.3f" $design \
      $slack [scale_factor $slack]]
    if {$slack < $launch_allowance} {
      puts [format "budget: %s leaves a receiving unit less than its netlist delay, because its\
        worst slack is below the launch allowance of %.0f ps" $design $launch_allowance]
    }
  }

  # Scale the budgets of every unit instance on its own
  set instance_budgets [dict create]
  set feedthroughs [dict create]
  foreach line $rows {
    lassign $line block port direction arrival slack design driver feedthrough instance launched
    set budget [port_budget $arrival [dict get $worst_slack $design]]
    dict set instance_budgets $block [list $design $instance] [list $direction $port] \
      [list $budget $arrival $slack $launched]
    if {$feedthrough} {
      dict set feedthroughs $block $port 1
    }
  }

  # Take every budget of a unit from one instance in one netlist, the one that leaves the unit
  # least time on average over the ports that all its instances time. Budgets merged port by
  # port would let a path through the unit start at the latest input of one node kind and end
  # at the earliest output of another, and leave it less than either gives it. A port that
  # instance does not time takes the next instance in that order that does.
  set budgets [dict create]
  set chosen [dict create]
  dict for {block instances} $instance_budgets {
    set common {}
    set first 1
    dict for {source ports} $instances {
      if {$first} {
        set common [dict keys $ports]
        set first 0
      } else {
        set common [lmap key $common {
          if {![dict exists $ports $key]} {
            continue
          }
          set key
        }]
      }
    }
    set ranking {}
    dict for {source ports} $instances {
      set keys [expr {$common eq {} ? [dict keys $ports] : $common}]
      set total 0.0
      foreach key $keys {
        set budget [lindex [dict get $ports $key] 0]
        set total [expr {$total + ([lindex $key 0] eq "input" ? $network_period - $budget : $budget)}]
      }
      lappend ranking [list [expr {$total / [llength $keys]}] $source]
    }
    set ranking [lsort -real -index 0 [lsort -index 1 $ranking]]
    set filled [dict create]
    foreach entry $ranking {
      set source [lindex $entry 1]
      dict for {key entry} [dict get $instances $source] {
        lassign $key direction port
        if {![dict exists $budgets [list $block $direction $port]]} {
          dict set budgets [list $block $direction $port] $entry
          if {$source ne [lindex $ranking 0 1]} {
            dict incr filled [join $source]
          }
        }
      }
    }
    dict set chosen $block [list [lindex $ranking 0] $filled [llength $ranking]]
    puts [format "budget: %s takes %s of %s, %.1f ps per port, from %d instances" $block \
      [lindex $ranking 0 1 1] [lindex $ranking 0 1 0] [lindex $ranking 0 0] [llength $ranking]]
  }

  file mkdir $::env(BUDGET_DIR)
  foreach {block netlists pattern} $block_instances {
    # Round input and output delays up to the grid, and group ports of equal delay
    set groups [dict create]
    set held {}
    set worst {}
    dict for {key entry} $budgets {
      lassign $key key_block direction port
      lassign $entry budget arrival slack launched
      if {$key_block ne $block} {
        continue
      }
      if {$launched} {
        lappend held $port
      }
      if {$direction eq "output"} {
        set budget [expr {$network_period - $budget}]
      }
      dict lappend groups [list $direction \
        [expr {int(ceil($budget / $budget_grid - 0.001)) * $budget_grid}]] $port
      if {$worst eq "" || $slack < $worst} {
        set worst $slack
      }
    }
    set designs {}
    if {[dict exists $instance_budgets $block]} {
      set designs [lsort -unique [lmap source [dict keys [dict get $instance_budgets $block]] \
        {lindex $source 0}]]
    }

    # Count the ports whose delay leaves a unit less than its delay in some instance
    set short 0
    set shortest 0.0
    foreach line $rows {
      lassign $line row_block port direction arrival slack
      if {$row_block ne $block} {
        continue
      }
      set budget [lindex [dict get $budgets [list $block $direction $port]] 0]
      set margin [expr {$direction eq "input" ? $arrival + $slack - $budget : $budget - $arrival}]
      if {$margin < 0} {
        incr short
        set shortest [expr {min($shortest, $margin)}]
      }
    }

    # Write the fragment
    set path [file join $::env(BUDGET_DIR) $block.sdc]
    set output [open $path w]
    puts $output "# Measured port budgets of $block\n"
    puts $output "# Generated by syn/pnr/budget.tcl (make pnr-budgets) from the synthesized netlists"
    puts $output "# of [join $designs {, }]. Do not edit."
    puts $output "# Each row gives the input or output delay in ps of clk_noc and the port bits it\
      applies to"
    puts $output "# (name\[first:last\] for a range)."
    foreach design $designs {
      puts $output [format "# %s: worst slack through a unit port %.1f ps" $design \
        [dict get $worst_slack $design]]
      puts $output [format "# Budgets are %.0f ps plus the arrival times %.3f" $launch_allowance \
        [scale_factor [dict get $worst_slack $design]]]
    }
    if {[dict exists $chosen $block]} {
      lassign [dict get $chosen $block] choice filled count
      lassign $choice average source
      puts $output [format "# Budgets of %s in %s, which of %d instances leaves the unit" \
        [lindex $source 1] [lindex $source 0] $count]
      puts $output [format "# least time (%.1f ps per port)" $average]
      dict for {other ports} $filled {
        puts $output "# $ports ports that it does not time from [lindex $other 1] in [lindex $other 0]"
      }
    }
    if {$worst ne ""} {
      puts $output [format "# Worst slack through a port of this unit: %.1f ps" $worst]
    }
    if {$short > 0} {
      puts $output [format "# Rows of instances whose delay leaves less than they took: %d,\
        worst %.1f ps" $short $shortest]
    }
    if {[dict exists $feedthroughs $block]} {
      puts $output "# Outputs driven from outside the unit: [lsort [dict keys \
        [dict get $feedthroughs $block]]]"
    }
    puts $output "set unit_budgets \{"
    foreach key [lsort -dictionary [dict keys $groups]] {
      set line "  [join $key] \{"
      foreach range [bit_ranges [dict get $groups $key]] {
        if {[string length $line] + [string length $range] > 96} {
          puts $output $line
          set line "   "
        }
        append line " $range"
      }
      puts $output "$line \}"
    }
    puts $output "\}"
    puts $output "# Inputs driven by a flop or gate of another layout unit"
    set line "set unit_held \{"
    foreach range [bit_ranges $held] {
      if {[string length $line] + [string length $range] > 96} {
        puts $output $line
        set line "   "
      }
      append line " $range"
    }
    puts $output "$line \}"
    close $output
    puts [format "budget: %s %d groups written to %s, %d rows short of an instance delay\
      (worst %.1f ps)" $block [dict size $groups] $path $short $shortest]
    if {$designs eq ""} {
      puts "budget: error no netlist has an instance of $block"
      set missing 1
    }
  }
  if {[info exists missing]} {
    exit 1
  }
}

if {[info exists ::env(BUDGET_NETLIST)]} {
  measure
} else {
  write_fragments
}
