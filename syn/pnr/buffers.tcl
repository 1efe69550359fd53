# =============================================================================
# buffers.tcl : raise the buffer limit of timing repair
# =============================================================================

# Sourced before the clock tree and global routing stages of a unit that
# sets BUFFER_PERCENT. Hold repair at register file data pins can need more
# buffers than the default share of the instance count, and the flow stops
# with RSZ-0060 when that share is reached. The share cannot exceed 100 %,
# so a repair that reaches it is run once more on the grown design.
if {[info exists ::env(SX_MAX_BUFFER_PERCENT)] && $::env(SX_MAX_BUFFER_PERCENT) ne ""
    && [llength [info procs sx_repair_timing_default]] == 0} {
  rename repair_timing_helper sx_repair_timing_default

  proc repair_timing_helper {args} {
    set percent $::env(SX_MAX_BUFFER_PERCENT)
    if {[catch {sx_repair_timing_default {*}$args -max_buffer_percent $percent} message]} {
      if {![string match "*RSZ-0060*" $message]} {
        error $message
      }
      puts "buffers.tcl: buffer limit reached, repairing again on the grown design"
      sx_repair_timing_default {*}$args -max_buffer_percent $percent
    }
  }
}
