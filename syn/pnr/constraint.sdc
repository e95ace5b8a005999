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

# Set one port group's input budget
proc port_in {ports max_delay} {
  set_input_delay -max $max_delay -clock io_clock [get_ports $ports]
  set_input_delay -min $::launch_min -clock io_clock [get_ports $ports]
}

# Set one port group's output budget
proc port_out {ports max_delay} {
  set_output_delay -max $max_delay -clock core_clock [get_ports $ports]
  set_output_delay -min $::capture_min -clock core_clock [get_ports $ports]
}

switch $unit {
  gdp_valid_decoder {
    # Program table tile read (218 ps) and the wire to the decoder
    port_in {i_prog*} 500
    # Packet pipeline flops in the top
    port_in {i_bitmap* i_prog_ok} 300
    # Ready chain from the framer through the merger, crossbar and top
    port_in {i_advance} 1500
    # Scan enable from outside the block
    port_in {i_test_enable} 1250
    # Slot map and emit bits feed the crossbar resolution and updater adds
    port_out {o_map* o_emitted_p2* o_growth_*} 1560
    # Header overflow is captured in the top
    port_out {o_hdr_over} 300
  }
  gdp_hdr_xbar {
    # Head stage flops in the top and the decoder
    port_in {i_head_valid i_head_phv*} 300
    port_in {i_head_map*} 400
    # Head control has one inverter after its flops
    port_in {i_head_ctrl*} 400
    # Ready chain from the framer through the merger
    port_in {i_beat_ready} 800
    # Synchronous reset and scan enable from outside the block
    port_in {i_rst_n i_test_enable} 1250
    # Head take joins the advance, which must reach the stage clock gates
    port_out {o_head_take} 1825
    # Header beats feed the merger's join and buffer logic
    port_out {o_beat_valid o_beat*} 1500
    # Idle feeds the status register in the top
    port_out {o_idle} 600
  }
  default {
    error "constraint.sdc: no port budgets for $unit"
  }
}
