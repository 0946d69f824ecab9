# Port budgets on the built clock tree

# Return the early and late arrival of the clock's rising edge at a pin
proc clock_leaf_arrival {pin scene} {
  set text [sta::with_output_to_variable report {
    report_arrival -scene $scene -digits 3 $pin
  }]
  if {![regexp {\(clk \^\) r ([-0-9.]+):([-0-9.]+)} $report -> early late]} {
    error "port budget: no arrival of clk at [get_full_name $pin] in $scene"
  }
  return [list $early $late]
}

# Name the earliest and latest leaves and read the SDC again with them
# For each corner the earliest early arrival and the latest late arrival over
# every register clock pin bound the tree. The leaf that is earliest at one
# corner need not be earliest at the other, so each reference comes with the
# margin by which it misses the bound at its worse corner.
proc set_port_budgets {} {
  set scenes $::env(CORNERS)
  set leaves [all_registers -clock_pins]
  if {[llength $leaves] == 0} {
    error "port budget: the block has no register clock pin"
  }

  # Read every leaf's arrivals at each corner
  foreach scene $scenes {
    set earliest($scene) ""
    set latest($scene) ""
  }
  set index 0
  foreach pin $leaves {
    foreach scene $scenes {
      lassign [clock_leaf_arrival $pin $scene] early late
      set arrival($index,$scene) [list $early $late]
      if {$earliest($scene) eq "" || $early < $earliest($scene)} {
        set earliest($scene) $early
        set early_leaf($scene) $index
      }
      if {$latest($scene) eq "" || $late > $latest($scene)} {
        set latest($scene) $late
        set late_leaf($scene) $index
      }
    }
    incr index
  }

  # Take the candidate leaf that misses its bound by the least
  set best_early ""
  set best_late ""
  foreach scene $scenes {
    foreach kind {early late} {
      if {$kind eq "early"} {
        set candidate $early_leaf($scene)
      } else {
        set candidate $late_leaf($scene)
      }
      set miss 0.0
      foreach other $scenes {
        lassign $arrival($candidate,$other) early late
        if {$kind eq "early"} {
          set miss [expr {max($miss, $early - $earliest($other))}]
        } else {
          set miss [expr {max($miss, $latest($other) - $late)}]
        }
      }
      if {[set best_$kind] eq "" || $miss < [lindex [set best_$kind] 1]} {
        set best_$kind [list $candidate $miss]
      }
    }
  }

  # Read the constraints again on the two leaves
  set ::port_early_pin [lindex $leaves [lindex $best_early 0]]
  set ::port_early_margin [lindex $best_early 1]
  set ::port_late_pin [lindex $leaves [lindex $best_late 0]]
  set ::port_late_margin [lindex $best_late 1]
  read_sdc $::env(PORT_BUDGET_SDC)
  set_propagated_clock [all_clocks]

  foreach scene $scenes {
    puts [format "port budget: %s leaves %.2f ps to %.2f ps" $scene $earliest($scene) $latest($scene)]
  }
  puts [format "port budget: early leaf %s, margin %.2f ps" \
    [get_full_name $::port_early_pin] $::port_early_margin]
  puts [format "port budget: late leaf %s, margin %.2f ps" \
    [get_full_name $::port_late_pin] $::port_late_margin]
}
