# Gerlach-DPRS unit layout constraints (ps)

set unit $::env(DESIGN_NAME)
current_design $unit

set clk_period 3125
set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port

# Launch the inputs from a virtual clock with the neighbours' tree delay
# The neighbours' flops sit on the same clock tree, about 250 ps deep at WC after CTS. Timing
# the inputs from the ideal edge instead makes the flow pad every input with hold buffers.
set tree_latency 250
create_clock -name io_clock -period $clk_period
set_clock_latency -source $tree_latency [get_clocks io_clock]

# Fastest clock-to-output of a neighbour's flop and hold margin of its capture, at BC
set launch_min 20
set capture_min 10

set budgeted {}

# Collect the ports of one group, a pattern that matches nothing is an error
proc budget_ports {ports} {
  set found [get_ports -quiet $ports]
  if {[llength $found] == 0} {
    error "constraint.sdc: no port matches $ports"
  }
  foreach port $found {
    lappend ::budgeted [get_full_name $port]
  }
  return $found
}

# Set the latest arrival of an input group, counted from the ideal clock edge
proc port_in {ports arrival} {
  set found [budget_ports $ports]
  set_input_delay -max [expr {$arrival - $::tree_latency}] -clock io_clock $found
  set_input_delay -min $::launch_min -clock io_clock $found
}

# Set the time by which an output group must be valid, counted from the ideal clock edge
# The capturing flop's own tree delay is left out, which keeps it as margin.
proc port_out {ports required} {
  set found [budget_ports $ports]
  set_output_delay -max [expr {$::clk_period - $required}] -clock core_clock $found
  set_output_delay -min $::capture_min -clock core_clock $found
}

# Common arrival and required times
# A neighbour's flop output arrives at 500 ps. An output into a neighbour's logic must be
# valid 50 ps before that, and an output into a neighbour's flop by 2875 ps. The block's own
# ports keep the block budget of 40% of the cycle outside.
set flop_out 500
set logic_in 450
set flop_in 2875
set block_in 1250
set block_out 1875

# Ready chain, each unit's arrival and required time
# The framer's ready comes from its buffer state and passes through the merger, the crossbar
# and the packet pipeline before it reaches the stage clock gates and the PHV ready.
set framer_ready 500
set merger_ready 850
set xbar_take 1300
set pipe_advance 1550
set pipe_fire 1750

switch $unit {
  gdp_valid_decoder {
    # Program table tile read (218 ps) and its wire
    port_in {i_prog*} 700
    # Packet pipeline flops
    port_in {i_bitmap* i_prog_ok} $flop_out
    # Pipeline advance
    port_in {i_advance} [expr {$pipe_advance + 50}]
    # Scan enable from the block port
    port_in {i_test_enable} $block_in
    # Slot map, emit bits and growth feed the crossbar, updater and packet pipeline logic
    port_out {o_map* o_emitted_p2* o_growth_* o_hdr_over} $logic_in
  }
  gdp_hdr_xbar {
    # Head stage flops in the packet pipeline and the decoder
    port_in {i_head_valid i_head_phv* i_head_map*} $flop_out
    # Head control has a few gates after its flops
    port_in {i_head_ctrl*} [expr {$flop_out + 100}]
    # Ready from the merger
    port_in {i_beat_ready} [expr {$merger_ready + 50}]
    # Reset and scan enable from the block ports
    port_in {i_rst_n i_test_enable} $block_in
    # Head take joins the pipeline advance
    port_out {o_head_take} $xbar_take
    # Header beats feed the merger's join logic
    port_out {o_beat_valid o_beat*} $logic_in
    # Idle reaches the status register through the packet pipeline
    port_out {o_idle} 2000
  }
  default {
    error "constraint.sdc: no port budgets for $unit"
  }
}

# Check that every port has a budget
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {$name ne "i_clk" && [lsearch -exact $::budgeted $name] < 0} {
    error "constraint.sdc: no budget for port $name"
  }
}
