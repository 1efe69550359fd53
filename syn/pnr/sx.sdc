# =============================================================================
# sx.sdc : unit constraints for layout
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
set clk_period 1875

create_clock -name clk -period $clk_period [get_ports clk]

# Setup takes 30 ps of period jitter from the clock source and 20 ps of
# clock tree variation, which the flow does not derate. Hold compares
# launch and capture on one edge, so the jitter cancels and only the tree
# variation remains.
set clk_setup_uncertainty 50
set clk_hold_uncertainty  20

set_clock_uncertainty -setup $clk_setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $clk_hold_uncertainty  [get_clocks clk]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------
# Every unit port faces another unit on the same clock. A fifth of the period
# is given to the neighbour's flop and the top-level wire at each port, so a
# unit keeps 1,500 ps for port-to-flop and flop-to-port logic. The sum across
# a boundary is checked by the whole-design timing run.
set sx_input_max  375
set sx_output_max 375

# The shortest source is a neighbour's flop on the port, whose clock to
# output is above 30 ps at the fast corner. The receiving flop's hold time
# is taken as zero.
set sx_input_min  30
set sx_output_min 0

# rst_n leaves a flop of sx_rst_sync, so it takes the same budget as the
# data inputs and its recovery and removal are checked at every flop.
set sx_data_in   [delete_from_list [all_inputs] [get_ports clk]]

# Port delays are taken from the clock pin of one of the unit's own flops.
# A neighbour's flop is clocked through a tree of about the same insertion
# delay, so this keeps port hold checks from counting that tree as skew.
set sx_clock_pins {}
foreach pin [all_registers -clock_pins] {
  lappend sx_clock_pins [get_full_name $pin]
}
set sx_reference [lindex [lsort $sx_clock_pins] 0]

if {$sx_reference eq ""} {
  set sx_port_clock [list -clock clk]
} else {
  set sx_port_clock [list -clock clk -reference_pin [get_pins $sx_reference]]
}

set_input_delay  -max $sx_input_max  {*}$sx_port_clock $sx_data_in
set_input_delay  -min $sx_input_min  {*}$sx_port_clock $sx_data_in
set_output_delay -max $sx_output_max {*}$sx_port_clock [all_outputs]
set_output_delay -min $sx_output_min {*}$sx_port_clock [all_outputs]
