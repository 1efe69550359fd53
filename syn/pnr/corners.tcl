# =============================================================================
# corners.tcl : per-corner slack and routed nets after extraction
# =============================================================================

set report_file [open $::env(REPORTS_DIR)/6_corners.rpt w]

# -----------------------------------------------------------------------------
# Worst slack per corner
# -----------------------------------------------------------------------------
foreach corner_name $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set paths [find_timing_paths -corner $corner_name -path_delay $min_max \
      -sort_by_slack -group_path_count 1]
    if {[llength $paths] == 0} {
      puts $report_file [format "%-6s %-6s %s" $corner_name $check none]
      continue
    }
    set slack [[lindex $paths 0] slack]
    puts $report_file [format "%-6s %-6s %s" $corner_name $check [sta::format_time $slack 1]]
  }
}

# -----------------------------------------------------------------------------
# Routed signal nets
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL" && [$net getWire] ne ""} {
    incr routed_nets
  }
}
puts $report_file "nets   $signal_nets"
puts $report_file "routed $routed_nets"

close $report_file
