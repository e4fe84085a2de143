# Reset, crossing and uncertainty reports

# Split a scene into a report label and the arguments of a path search
proc scene_words {scene} {
  if {$scene eq ""} {
    return [list "" {}]
  }
  return [list " $scene" [list -scenes $scene]]
}

# Print the uncertainty that the setup and hold slacks of a scene are taken against, read from
# the clock uncertainty line of the worst path of each check into a flop
proc report_uncertainty {tag scene} {
  lassign [scene_words $scene] label scene_args
  set data_pins [all_registers -data_pins]
  foreach {check min_max} {setup max hold min} {
    set value none
    if {[llength $data_pins] > 0} {
      sta::redirect_string_begin
      report_checks -path_delay $min_max {*}$scene_args -to $data_pins -group_path_count 1 \
        -format full_clock -digits 1
      set text [sta::redirect_string_end]
      if {[regexp -line {^\s*(-?[0-9.]+)\s+-?[0-9.]+\s+clock uncertainty} $text -> delay]} {
        set value [format %.0f [expr {abs($delay)}]]
      }
    }
    puts "$tag uncertainty$label $check $value"
  }
}

# Print the worst recovery and removal path of every asynchronous reset pin
proc report_reset_release {tag scene} {
  lassign [scene_words $scene] label scene_args
  set reset_pins [all_registers -async_pins]
  foreach {check min_max} {recovery max removal min} {
    if {[llength $reset_pins] == 0} {
      puts "$tag $check$label none"
      continue
    }
    set ends [find_timing_paths -path_delay $min_max {*}$scene_args -to $reset_pins \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      puts "$tag $check$label none"
      continue
    }
    set worst [lindex $ends 0]
    puts [format "$tag %s%s %.1f %s %s" $check $label [get_property $worst slack] \
      [get_full_name [get_property $worst startpoint]] \
      [get_full_name [get_property $worst endpoint]]]
  }
}

# Arrival of a path at its endpoint, from the launch edge at the clock source
proc path_arrival {path_end} {
  return [get_property [lindex [get_property $path_end points] end] arrival]
}

# Print the crossing paths between the network and tile clocks by kind, and the skew of each
# Gray pointer bus at its synchronizer. A reset path ends at the asynchronous pin of a flop on
# the other clock, which the network reset stage reaches through the tile reset of a crossing. A
# pointer or phase path ends in the first flop of a synchronizer (u_*_ptr_sync, u_peer_sync),
# and every other crossing path is a FIFO storage read on the pop side. The skew of a bus is its latest bit at the slow end against its earliest bit
# at the fast end, and must stay below one period of the faster clock.
proc report_crossings {tag scene} {
  lassign [scene_words $scene] label scene_args
  if {[llength [get_clocks -quiet clk_noc]] == 0 || [llength [get_clocks -quiet tile_clk]] == 0} {
    puts "$tag crossing$label none"
    return
  }
  set bound [expr {min([get_property [get_clocks clk_noc] period], \
    [get_property [get_clocks tile_clk] period])}]
  set buses [dict create]
  foreach {launch capture} {clk_noc tile_clk tile_clk clk_noc} {
    set ends [find_timing_paths -path_delay max {*}$scene_args -from [get_clocks $launch] \
      -to [get_clocks $capture] -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
    set count [dict create pointer 0 phase 0 storage 0 reset 0]
    set worst [dict create]
    foreach path_end $ends {
      set endpoint [get_full_name [get_property $path_end endpoint]]
      if {[regexp {/(RESETN|SETN)$} $endpoint]} {
        set kind reset
      } elseif {[string match *_ptr_sync* $endpoint]} {
        set kind pointer
        regsub {\[[0-9]+\](\$[^/]*)?/D$} $endpoint {} bus
        dict lappend buses $bus [list [get_property $path_end endpoint] [path_arrival $path_end]]
      } elseif {[string match *peer_sync* $endpoint]} {
        set kind phase
      } else {
        set kind storage
      }
      dict incr count $kind
      set slack [get_property $path_end slack]
      if {![dict exists $worst $kind] || $slack < [dict get $worst $kind]} {
        dict set worst $kind $slack
      }
    }
    foreach kind {pointer phase storage reset} {
      if {[dict get $count $kind] == 0} {
        puts "$tag crossing$label $launch $capture $kind 0 paths"
        continue
      }
      puts [format "$tag crossing%s %s %s %s %d paths %.1f" $label $launch $capture $kind \
        [dict get $count $kind] [dict get $worst $kind]]
    }
  }

  # Take the earliest arrival of each bit from its fastest path, which the hold false path
  # leaves unconstrained
  dict for {bus bits} $buses {
    set latest {}
    set earliest {}
    foreach bit $bits {
      lassign $bit pin arrival
      set fast [find_timing_paths -path_delay min {*}$scene_args -to $pin -unconstrained \
        -group_path_count 1]
      set early [expr {[llength $fast] > 0 ? [path_arrival [lindex $fast 0]] : $arrival}]
      set latest [expr {$latest eq "" ? $arrival : max($latest, $arrival)}]
      set earliest [expr {$earliest eq "" ? $early : min($earliest, $early)}]
    }
    puts [format "$tag gray%s %s %d bits skew %.1f bound %.0f" $label $bus [llength $bits] \
      [expr {$latest - $earliest}] $bound]
  }
}
