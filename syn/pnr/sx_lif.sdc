# =============================================================================
# sx_lif.sdc : line interface constraints, six clock domains
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
# The file serves sx_lif_top and each of its units laid out alone. A clock
# is created only when its port exists, and sx_lif_rxq names the clock of
# its one lane rxq_lane_clk.
set lif_core_period 1875
set lif_lane_period 2289
set lif_lanes       4

set lif_clock_ports [list clk clk $lif_core_period]
for {set lane 0} {$lane < $lif_lanes} {incr lane} {
  lappend lif_clock_ports rx_lane_clk$lane "rx_lane_clk\[$lane\]" $lif_lane_period
}
lappend lif_clock_ports rx_lane_clk rxq_lane_clk $lif_lane_period
lappend lif_clock_ports tx_lane_clk tx_lane_clk  $lif_lane_period

set lif_clocks {}
set lif_clock_port_names {}
foreach {name port period} $lif_clock_ports {
  set found [get_ports -quiet $port]
  if {[llength $found] == 0} {
    continue
  }
  create_clock -name $name -period $period $found
  lappend lif_clocks $name
  lappend lif_clock_port_names [get_full_name $found]
}
if {[llength $lif_clocks] == 0} {
  error "sx_lif.sdc: no clock port found"
}

# Uncertainty. The core clock carries 30 ps of period jitter from its
# source. Each lane clock edge lies within 40 ps of its ideal position, so
# two adjacent lane periods differ by up to 80 ps. Both take 20 ps of clock
# tree variation, which the flow does not derate. Hold compares launch and
# capture on one edge, so only the tree variation remains.
set lif_core_setup_uncertainty 50
set lif_lane_setup_uncertainty 100
set lif_hold_uncertainty       20

foreach name $lif_clocks {
  if {$name eq "clk"} {
    set setup $lif_core_setup_uncertainty
  } else {
    set setup $lif_lane_setup_uncertainty
  }
  set_clock_uncertainty -setup $setup                [get_clocks $name]
  set_clock_uncertainty -hold  $lif_hold_uncertainty [get_clocks $name]
}

# -----------------------------------------------------------------------------
# Asynchronous domains
# -----------------------------------------------------------------------------
# The six clocks are unrelated. -allow_paths keeps the crossings timed,
# because OpenSTA drops a max delay on a path between asynchronous groups.
# A crossing left without a max delay below is then timed against the
# nearest pair of edges and shows up as a violation.
if {[llength $lif_clocks] > 1} {
  set lif_groups {}
  foreach name $lif_clocks {
    lappend lif_groups -group [get_clocks $name]
  }
  set_clock_groups -name lif_async -asynchronous -allow_paths {*}$lif_groups
}

# Hold between unrelated edges has no meaning
foreach from $lif_clocks {
  foreach to $lif_clocks {
    if {$from ne $to} {
      set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
    }
  }
}

# -----------------------------------------------------------------------------
# Crossings
# -----------------------------------------------------------------------------
# Every bound is at most one period of the receiving clock, with the clock
# trees left out (-ignore_clock_latency, the datapath-only form of OpenSTA).
#
# Gray-coded pointers and counts and the sx_sync levels: every bit of a
# gray code must reach its capture flop within one receiving period, so
# the synchronized value is never more than one step old. The bound is also
# kept within one sending period, because a gray code can step on every
# sending edge and two steps in flight at once could be captured mixed.
#
# FIFO storage to the read-clock register: an entry is written on the
# edge that advances the write pointer, and that pointer takes two read
# edges to cross, so one read period bounds the path through the read mux.
#
# The top bit of a gray pointer equals the top bit of its binary pointer,
# so synthesis can keep either name on that net and both are listed.
set lif_sync_nets [get_nets -quiet -hierarchical {
  *afifo_wr_gray_q* *afifo_rd_gray_q* *afifo_wr_bin_q* *afifo_rd_bin_q*
  *rxq_ovf_toggle_q *txl_run_q *txl_underflow_toggle_q
  *txr_cycle_gray_q* *txr_lane_up_q
}]
set lif_data_nets [get_nets -quiet -hierarchical *u_fifo.g_slice*.g_entry*.word_q*]

# A design with more than one clock must hold both kinds of crossing.
if {[llength $lif_clocks] > 1 && ([llength $lif_sync_nets] == 0 || [llength $lif_data_nets] == 0)} {
  error "sx_lif.sdc: crossing nets not found in the netlist"
}

# The crossings pass through the drivers of these nets. OpenSTA 3.1 crashes
# on a -through list of nets combined with -from and -to clocks, so the
# driver pins are given instead.
set lif_sync_pins {}
set lif_data_pins {}
if {[llength $lif_clocks] > 1} {
  set lif_sync_pins [get_pins -of_objects $lif_sync_nets -filter "direction == output"]
  set lif_data_pins [get_pins -of_objects $lif_data_nets -filter "direction == output"]
}

proc lif_period {name} {
  return [get_property [get_clocks $name] period]
}

foreach from $lif_clocks {
  foreach to $lif_clocks {
    if {$from eq $to} {
      continue
    }
    set read_period [lif_period $to]
    set sync_bound [expr {min([lif_period $from], $read_period)}]
    set_max_delay $sync_bound -ignore_clock_latency \
        -from [get_clocks $from] -through $lif_sync_pins -to [get_clocks $to]
    set_max_delay $read_period -ignore_clock_latency \
        -from [get_clocks $from] -through $lif_data_pins -to [get_clocks $to]
  }
}

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# A fifth of the receiving or sending period is given to the far flop and
# the wire at each port. The shortest source is a flop whose clock to
# output is above 30 ps at the fast corner, and the receiving flop's hold
# time is taken as zero. Port delays are taken from the clock pin of one of
# the block's own flops of that domain, as in the unit constraints, so that
# port hold checks do not count the clock tree as skew.
set lif_input_min  30
set lif_output_min 0

proc lif_port_clock {name} {
  set pins {}
  foreach pin [all_registers -clock [get_clocks $name] -clock_pins] {
    lappend pins [get_full_name $pin]
  }
  set reference [lindex [lsort $pins] 0]
  if {$reference eq ""} {
    return [list -clock $name]
  }
  return [list -clock $name -reference_pin [get_pins $reference]]
}

proc lif_ports {name inputs outputs} {
  global lif_input_min lif_output_min
  set budget [expr {[lif_period $name] / 5.0}]
  set port_clock [lif_port_clock $name]
  if {[llength $inputs] > 0} {
    set_input_delay  -max $budget         {*}$port_clock $inputs
    set_input_delay  -min $lif_input_min  {*}$port_clock $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $budget         {*}$port_clock $outputs
    set_output_delay -min $lif_output_min {*}$port_clock $outputs
  }
}

# Lane ports, by clock. The ports of one lane clock are given as lists of
# names, because a bus of the top is split between the lanes.
set lif_lane_inputs {}
set lif_lane_outputs {}
for {set lane 0} {$lane < $lif_lanes} {incr lane} {
  set names [list "rx_lane_rst_n\[$lane\]"]
  for {set bit [expr {64 * $lane}]} {$bit < 64 * ($lane + 1)} {incr bit} {
    lappend names "rx_lane_data\[$bit\]"
  }
  lappend lif_lane_inputs rx_lane_clk$lane $names
  lappend lif_lane_outputs rx_lane_clk$lane {}
}
lappend lif_lane_inputs rx_lane_clk {rxq_lane_rst_n rxq_lane_data*}
lappend lif_lane_outputs rx_lane_clk {}
lappend lif_lane_inputs tx_lane_clk {tx_lane_rst_n}
lappend lif_lane_outputs tx_lane_clk {tx_lane_data*}

set lif_lane_port_names {}
foreach {name input_names} $lif_lane_inputs {name_out output_names} $lif_lane_outputs {
  if {[lsearch -exact $lif_clocks $name] < 0} {
    continue
  }
  set inputs [get_ports -quiet $input_names]
  set outputs [get_ports -quiet $output_names]
  if {[llength $inputs] == 0} {
    error "sx_lif.sdc: no input port of $name"
  }
  lif_ports $name $inputs $outputs
  foreach port [concat $inputs $outputs] {
    lappend lif_lane_port_names [get_full_name $port]
  }
}

# Core ports: every other port, rst_n included
set lif_core_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[lsearch -exact $lif_clock_port_names $name] < 0 && [lsearch -exact $lif_lane_port_names $name] < 0} {
    lappend lif_core_inputs $port
  }
}
set lif_core_outputs {}
foreach port [all_outputs] {
  if {[lsearch -exact $lif_lane_port_names [get_full_name $port]] < 0} {
    lappend lif_core_outputs $port
  }
}
lif_ports clk $lif_core_inputs $lif_core_outputs

# -----------------------------------------------------------------------------
# Resets
# -----------------------------------------------------------------------------
# Resets carry no false path of their own. The bounds below apply to the
# reset ports of sx_lif_top. A unit receives its resets from synchronizers
# of the top, so a reset port of a unit that reached another domain would
# show as a violation.
#
# rst_n also clears the reset synchronizer of each lane side. Assertion is
# asynchronous and the release is resynchronized, so one lane period bounds
# it like any other synchronizer input.
if {[current_design] eq "sx_lif_top"} {
  foreach to $lif_clocks {
    if {$to ne "clk"} {
      set_max_delay [lif_period $to] -ignore_clock_latency \
          -from [get_ports rst_n] -to [get_clocks $to]
    }
  }

  # Each lane reset enters the clk domain as data, on the D pin of an
  # sx_sync level, so one clk period bounds it like any synchronizer input.
  # The synchronized reset then leaves a clk flop and reaches the reset pins
  # of its clk flops, where recovery and removal are checked against clk as
  # for any path inside the domain.
  set lif_lane_resets [get_ports tx_lane_rst_n]
  for {set lane 0} {$lane < $lif_lanes} {incr lane} {
    lappend lif_lane_resets [get_ports "rx_lane_rst_n\[$lane\]"]
  }
  set_max_delay $lif_core_period -ignore_clock_latency \
      -from $lif_lane_resets -to [get_clocks clk]
}
