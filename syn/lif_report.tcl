# =============================================================================
# lif_report.tcl : worst slack of each line interface clock
# =============================================================================
# Sourced by syn/lif.sh in sta and openroad after the constraints

# Data pins only, because the resets are not buffered before placement
set sta_recovery_removal_checks_enabled 0

# Register names survive only on the nets, so a point is named by the net
# its cell drives, looking one inverter further for an unnamed one.
proc lif_point_name {pin} {
  if {[catch {get_cells -of_objects $pin} cell] || [llength $cell] == 0} {
    return [get_full_name $pin]
  }
  set candidates [get_pins -of_objects $cell -filter "direction == output"]
  foreach out $candidates {
    set name [get_full_name [get_nets -of_objects $out]]
    if {![regexp {^_[0-9]+_$} $name]} {
      return $name
    }
  }
  foreach out $candidates {
    foreach load [get_pins -of_objects [get_nets -of_objects $out] -filter "direction == input"] {
      set next [get_cells -of_objects $load]
      foreach next_out [get_pins -of_objects $next -filter "direction == output"] {
        set name [get_full_name [get_nets -of_objects $next_out]]
        if {![regexp {^_[0-9]+_$} $name]} {
          return "~$name"
        }
      }
    }
  }
  return [get_full_name $pin]
}

proc lif_worst {label from to} {
  set ends [find_timing_paths -path_delay max -from $from -to $to \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    puts "slack $label none"
    return
  }
  set worst [lindex $ends 0]
  set start [get_property $worst startpoint]
  set end [get_property $worst endpoint]
  puts [format "slack %s %.1f %s %s %s %s" $label [get_property $worst slack] \
      [get_full_name $start] [get_full_name $end] [lif_point_name $start] [lif_point_name $end]]
}

# Every register clocked, every endpoint constrained, no loop
if {[check_setup -verbose -unconstrained_endpoints -no_clock -multiple_clock -loops \
    -generated_clocks]} {
  puts "setup_check clean"
} else {
  puts "setup_check dirty"
}

# Paths inside each domain, ports included, and crossings into it
foreach name $lif_clocks {
  lif_worst $name [get_clocks $name] [get_clocks $name]
  set others {}
  foreach other $lif_clocks {
    if {$other ne $name} {
      lappend others $other
    }
  }
  lif_worst "into_$name" [get_clocks $others] [get_clocks $name]
}

report_checks -path_delay max -group_path_count 1 -format full -fields {fanout cap slew} \
    > $::env(LIF_TIMING)
puts [format "worst %.1f" [sta::worst_slack -max]]
puts "report end"
