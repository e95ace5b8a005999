# Gerlach-DPRS unit layout constraints (ps)

set unit $::env(DESIGN_NAME)
current_design $unit

set clk_period 3125
set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port

# Clock tree delay of each unit at WC after CTS
# A neighbour's flop is taken to be clocked with this unit's own latest tree delay. Timing the
# inputs from the ideal edge instead makes the flow pad every input with hold buffers, because
# the gated trees are up to 430 ps deep.
set tree_latency [dict get {
  gdp_valid_decoder 300
  gdp_hdr_xbar 450
  gdp_payload_merger 350
  gdp_out_framer 250
  gdp_pnr_tables 350
  gdp_pkt_pipe 480
  gdp_field_updater 350
} $unit]

# Launch the inputs from a virtual clock that carries the tree delay
create_clock -name io_clock -period $clk_period
set_clock_latency -source $tree_latency [get_clocks io_clock]

# Clock uncertainty
# Setup keeps 80 ps, about 2.5 % of the period, for the PLL's jitter and a sign-off margin.
# Hold keeps 20 ps for the clock skew and jitter that the timing model leaves out.
# Only the flops' clock carries it. An output port is a budget point inside the cycle, and the
# flop that captures the path in the next unit takes the uncertainty once for the whole path.
set_clock_uncertainty -setup 80 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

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

# Set the latest arrival of an input group after the clock reaches the flops
proc port_in {ports arrival} {
  set found [budget_ports $ports]
  set_input_delay -max $arrival -clock io_clock $found
  set_input_delay -min $::launch_min -clock io_clock $found
}

# Set the time after the clock reaches the flops by which an output group must be valid
# Outputs are timed against the virtual clock, whose source latency carries the tree delay.
# Hold at a unit boundary is checked once, at the capturing unit's inputs.
proc port_out {ports required} {
  set found [budget_ports $ports]
  set_output_delay -max [expr {$::clk_period - $required}] -clock io_clock $found
  set_output_delay -min [expr {$::capture_min + $::tree_latency}] -clock io_clock $found
}

# Common arrival and required times
# A neighbour's flop output arrives at 250 ps. An output into a neighbour's logic must be
# valid 50 ps before that, and an output into a neighbour's flop by 2625 ps. The block's own
# ports keep the block budget of 40% of the cycle outside.
set flop_out 250
set logic_in 200
set flop_in 2625
set block_in 1250
set block_out 1875

# Ready chain, each unit's arrival and required time
# The framer's ready comes from its buffer state and passes through the merger, the crossbar
# and the packet pipeline before it reaches the stage clock gates and the PHV ready. The
# merger's ready also waits for its decode of the header beat from the crossbar.
set framer_ready 250
set merger_ready 1000
set xbar_take 1450
set pipe_advance 1700
set pipe_fire 1900

# Idle chain, each unit's required time
# The register file captures idle in its APB read data flop, not at its output, so the chain
# has most of the cycle. Every stage keeps several hundred ps over its logic and wire.
set unit_idle 1000
set pipe_idle 2000

switch $unit {
  gdp_valid_decoder {
    # Program table tile read (218 ps) and its wire
    port_in {i_prog*} 450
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
    port_out {o_idle} $unit_idle
  }
  gdp_payload_merger {
    # Offset push is the PHV handshake, the offset comes from the block port
    port_in {i_offset_push} [expr {$pipe_fire + 50}]
    port_in {i_offset*} $block_in
    # Payload stream, reset and scan enable from the block ports
    port_in {i_s_* i_rst_n i_test_enable} $block_in
    # Header beats from the crossbar's X2 flops
    port_in {i_hdr_valid i_hdr*} $flop_out
    # Ready from the framer
    port_in {i_beat_ready} [expr {$framer_ready + 50}]
    # Offset queue full feeds the PHV ready logic
    port_out {o_offset_full} $logic_in
    # Payload ready is a block output
    port_out {o_s_tready} $block_out
    # Header ready goes back to the crossbar
    port_out {o_hdr_ready} $merger_ready
    # Beat valid drives the framer's entry clock gates, the beat its cut logic and entries
    port_out {o_beat_valid} 750
    port_out {o_beat*} 2050
    # Idle reaches the status register through the packet pipeline
    port_out {o_idle} $unit_idle
  }
  gdp_out_framer {
    # MAX_LEN register in the APB register file
    port_in {i_max_len*} $flop_out
    # Beat valid and beat from the merger's join logic
    port_in {i_beat_valid} 800
    port_in {i_beat*} 2100
    # Sink ready, reset and scan enable from the block ports
    port_in {i_m_tready i_rst_n i_test_enable} $block_in
    # Ready starts the ready chain from the buffer state
    port_out {o_beat_ready} $framer_ready
    # Output stream is a block output
    port_out {o_m_*} $block_out
    # Events follow the sink ready and feed the counters in the APB register file
    port_out {o_event*} 2000
    # Idle reaches the status register through the packet pipeline
    port_out {o_idle} $unit_idle
  }
  gdp_pnr_tables {
    # APB and the program index from the block ports
    port_in {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot* i_phv_prog*} $block_in
    port_in {i_rst_n} $block_in
    # Table read and packet count on the PHV handshake
    port_in {i_rd_en i_pkt_in} [expr {$pipe_fire + 50}]
    # Frame events from the framer
    port_in {i_frame_event*} 2050
    # Idle from the packet pipeline passes the status read mux into the read data flop
    port_in {i_idle} [expr {$pipe_idle + 50}]
    # APB response is a block output
    port_out {o_prdata* o_pready o_pslverr} $block_out
    # Settings feed the PHV ready, the valid bit lookup and the framer's cut logic
    port_out {o_enable o_active_bank o_prog_valid* o_rb_hold o_max_len*} $logic_in
    # Program read for the decoder and updater
    port_out {o_prog*} 400
  }
  gdp_pkt_pipe {
    # PHV port, reset and scan enable from the block ports
    port_in {i_phv_valid i_phv_data* i_phv_meta* i_rst_n i_test_enable} $block_in
    # Settings from the APB register file and the merger's offset queue flag
    port_in {i_enable i_rb_hold i_active_bank i_prog_valid* i_offset_full} $flop_out
    # Updater and decoder results
    port_in {i_patch* i_udp_zero i_len_wrap i_head_hdr_len* i_head_hdr_over} $flop_out
    # Head take from the crossbar
    port_in {i_head_take} [expr {$xbar_take + 50}]
    # Idle flags of the crossbar, merger and framer
    port_in {i_xbar_idle i_merger_idle i_framer_idle} [expr {$unit_idle + 50}]
    # PHV ready is a block output
    port_out {o_phv_ready} $block_out
    # Handshake and advance along the ready chain
    port_out {o_phv_fire} $pipe_fire
    port_out {o_advance} $pipe_advance
    # Stage taps feed the decoder and updater logic
    port_out {o_phv_p1* o_phv_p2* o_meta_p1* o_prog_ok_p1} $logic_in
    # Head stage feeds the crossbar, its control through a few gates
    port_out {o_head_valid o_head_phv*} $logic_in
    port_out {o_head_ctrl*} [expr {$flop_out + 50}]
    # Idle feeds the status read mux in the register file
    port_out {o_idle} $pipe_idle
  }
  gdp_field_updater {
    # Program table tile read (218 ps) and its wire
    port_in {i_prog*} 450
    # PHV taps and metadata from the packet pipeline flops
    port_in {i_phv* i_meta*} $flop_out
    # Emit bits and growth from the decoder flops
    port_in {i_emitted_p2* i_growth_*} $flop_out
    # Pipeline advance
    port_in {i_advance} [expr {$pipe_advance + 50}]
    # Scan enable from the block port
    port_in {i_test_enable} $block_in
    # Patches and flags feed the packet pipeline's patch logic and flops
    port_out {o_patch* o_udp_zero o_len_wrap} $logic_in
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
