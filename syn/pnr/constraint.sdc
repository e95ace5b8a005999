# Gerlach-DPRS unit layout constraints (ps)

set unit $::env(DESIGN_NAME)
current_design $unit

set clk_period 3125
set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port

# Clock trees of the units after CTS (latest flop at WC, earliest at BC)
# The earliest figure is what the neighbours assume. A unit whose tree comes out earlier meets
# it with hold buffers on its outputs. Maximum delays count from this unit's latest tree, and
# minimum delays from the ideal edge with the earliest tree of the launching units.
set trees {
  gdp_valid_decoder {300 130}
  gdp_hdr_xbar {450 200}
  gdp_payload_merger {350 150}
  gdp_out_framer {250 110}
  gdp_pnr_tables {350 150}
  gdp_pkt_pipe {480 210}
  gdp_field_updater {350 150}
}
lassign [dict get $trees $unit] tree_latency tree_early

# Neighbours' clock at the ideal edge
# Each port delay below adds the tree it counts from, because one clock latency cannot differ by
# port. One SDC serves both corners, and the WC hold check takes the BC launch, which is
# pessimistic there. The zero latency is explicit for make pnr-sta over an older database.
create_clock -name io_clock -period $clk_period
set_clock_latency -source 0 [get_clocks io_clock]

# Clock uncertainty
# Setup keeps 80 ps, about 2.5 % of the period, for the PLL's jitter and a sign-off margin.
# Hold keeps 20 ps for the clock skew and jitter that the timing model leaves out.
# Only the flops' clock carries it. An output port is a budget point inside the cycle, and the
# flop that captures the path in the next unit takes the uncertainty once for the whole path.
set_clock_uncertainty -setup 80 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

# Fastest clock-to-output of a flop at BC
set launch_min 20

# Earliest change of a block input after the rising edge of i_clk, from the interface
# specification. Every block output holds at least as long, so two blocks can abut.
set block_hold 130

# Return the earliest time after the edge at which a port launched by these units can change
proc earliest {launch} {
  set times {}
  foreach name $launch {
    if {$name eq "block"} {
      lappend times $::block_hold
    } else {
      lappend times [expr {[lindex [dict get $::trees $name] 1] + $::launch_min}]
    }
  }
  return [tcl::mathfunc::min {*}$times]
}

set budgeted {}

# Collect the ports of one group, a pattern that matches nothing is an error
proc budget_ports {ports} {
  set found [get_ports -quiet $ports]
  if {[llength $found] == 0} {
    error "constraint.sdc: no port matches $ports"
  }
  foreach port $found {
    set name [get_full_name $port]
    if {[lsearch -exact $::budgeted $name] >= 0} {
      error "constraint.sdc: port $name has two budgets"
    }
    lappend ::budgeted $name
  }
  return $found
}

# Budget an input group
# The maximum counts from this unit's latest tree, the minimum from the ideal edge.
proc port_in {ports arrival launch} {
  set found [budget_ports $ports]
  set_input_delay -max [expr {$::tree_latency + $arrival}] -clock io_clock $found
  set_input_delay -min [earliest $launch] -clock io_clock $found
}

# Budget an output group
# An output holds for the earliest tree that launches it, this unit's own unless logic passes
# an earlier launch through. The capturing unit times its input with the same figure.
proc port_out {ports required {launch ""}} {
  set found [budget_ports $ports]
  if {$launch eq ""} {
    set launch $::unit
  }
  set_output_delay -max [expr {$::clk_period - $::tree_latency - $required}] -clock io_clock $found
  set_output_delay -min [expr {-[earliest $launch]}] -clock io_clock $found
}

# Common arrival and required times
# A neighbour's flop output arrives at 250 ps. An output into a neighbour's logic must be
# valid 50 ps before that. The block's own ports keep the block budget of 40% of the cycle
# outside.
set flop_out 250
set logic_in 200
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

# Launches passed through chains of logic
# The ready chain starts at the framer's buffer flops and the idle chain takes the framer's
# idle, so both can change as early as the framer's tree. The PHV handshake also follows the
# PHV valid from the block port.
set ready_launch {gdp_out_framer}
set fire_launch {block gdp_out_framer}
set idle_launch {gdp_out_framer}

switch $unit {
  gdp_valid_decoder {
    # Program table tile read (218 ps) and its wire
    port_in {i_prog[*]} 450 gdp_pnr_tables
    # Packet pipeline flops
    port_in {i_bitmap* i_prog_ok} $flop_out gdp_pkt_pipe
    # Pipeline advance
    port_in {i_advance} [expr {$pipe_advance + 50}] $ready_launch
    # Scan enable from the block port
    port_in {i_test_enable} $block_in block
    # Slot map, emit bits and growth feed the crossbar, updater and packet pipeline logic
    port_out {o_map* o_emitted_p2* o_growth_* o_hdr_over} $logic_in
  }
  gdp_hdr_xbar {
    # Head stage flops in the packet pipeline and the decoder
    port_in {i_head_valid i_head_phv*} $flop_out gdp_pkt_pipe
    port_in {i_head_map*} $flop_out gdp_valid_decoder
    # Head control has a few gates after its flops, and passes the decoder's header length
    port_in {i_head_ctrl*} [expr {$flop_out + 100}] {gdp_valid_decoder gdp_pkt_pipe}
    # Ready from the merger
    port_in {i_beat_ready} [expr {$merger_ready + 50}] $ready_launch
    # Reset and scan enable from the block ports
    port_in {i_rst_n i_test_enable} $block_in block
    # Head take joins the pipeline advance
    port_out {o_head_take} $xbar_take $ready_launch
    # Header beats feed the merger's join logic
    port_out {o_beat_valid o_beat[*]} $logic_in
    # Idle reaches the status register through the packet pipeline
    port_out {o_idle} $unit_idle
  }
  gdp_payload_merger {
    # Offset push is the PHV handshake, the offset comes from the block port
    port_in {i_offset_push} [expr {$pipe_fire + 50}] $fire_launch
    port_in {i_offset[*]} $block_in block
    # Payload stream, reset and scan enable from the block ports
    port_in {i_s_* i_rst_n i_test_enable} $block_in block
    # Header beats from the crossbar's X2 flops
    port_in {i_hdr_valid i_hdr[*]} $flop_out gdp_hdr_xbar
    # Ready from the framer
    port_in {i_beat_ready} [expr {$framer_ready + 50}] gdp_out_framer
    # Offset queue full feeds the PHV ready logic
    port_out {o_offset_full} $logic_in
    # Payload ready is a block output, a flop gated by the reset
    port_out {o_s_tready} $block_out {block gdp_payload_merger}
    # Header ready goes back to the crossbar
    port_out {o_hdr_ready} $merger_ready $ready_launch
    # Beat valid drives the framer's entry clock gates, the beat its cut logic and entries
    port_out {o_beat_valid} 750
    port_out {o_beat[*]} 2050
    # Idle reaches the status register through the packet pipeline
    port_out {o_idle} $unit_idle
  }
  gdp_out_framer {
    # MAX_LEN register in the APB register file
    port_in {i_max_len*} $flop_out gdp_pnr_tables
    # Beat valid and beat from the merger's join logic
    port_in {i_beat_valid} 800 gdp_payload_merger
    port_in {i_beat[*]} 2100 gdp_payload_merger
    # Sink ready, reset and scan enable from the block ports
    port_in {i_m_tready i_rst_n i_test_enable} $block_in block
    # Ready starts the ready chain from the buffer state
    port_out {o_beat_ready} $framer_ready
    # Output stream is a block output
    port_out {o_m_*} $block_out
    # Events follow the sink ready and feed the counters in the APB register file
    port_out {o_event*} 2000 {block gdp_out_framer}
    # Idle reaches the status register through the packet pipeline
    port_out {o_idle} $unit_idle
  }
  gdp_pnr_tables {
    # APB and the program index from the block ports
    port_in {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot* i_phv_prog*} \
      $block_in block
    port_in {i_rst_n} $block_in block
    # Table read and packet count on the PHV handshake
    port_in {i_rd_en i_pkt_in} [expr {$pipe_fire + 50}] $fire_launch
    # Frame events from the framer
    port_in {i_frame_event*} 2050 gdp_out_framer
    # Idle from the packet pipeline passes the status read mux into the read data flop
    port_in {i_idle} [expr {$pipe_idle + 50}] $idle_launch
    # APB response is a block output, the ready gated by the reset
    port_out {o_prdata* o_pslverr} $block_out
    port_out {o_pready} $block_out {block gdp_pnr_tables}
    # Settings feed the PHV ready, the valid bit lookup and the framer's cut logic
    port_out {o_enable o_active_bank o_prog_valid* o_rb_hold o_max_len*} $logic_in
    # Program read for the decoder and updater
    port_out {o_prog[*]} 400
  }
  gdp_pkt_pipe {
    # PHV port, reset and scan enable from the block ports
    port_in {i_phv_valid i_phv_data* i_phv_meta* i_rst_n i_test_enable} $block_in block
    # Settings from the APB register file and the merger's offset queue flag
    port_in {i_enable i_rb_hold i_active_bank i_prog_valid*} $flop_out gdp_pnr_tables
    port_in {i_offset_full} $flop_out gdp_payload_merger
    # Updater and decoder results
    port_in {i_patch* i_udp_zero i_len_wrap} $flop_out gdp_field_updater
    port_in {i_head_hdr_len* i_head_hdr_over} $flop_out gdp_valid_decoder
    # Head take from the crossbar
    port_in {i_head_take} [expr {$xbar_take + 50}] $ready_launch
    # Idle flags of the crossbar, merger and framer
    port_in {i_xbar_idle} [expr {$unit_idle + 50}] gdp_hdr_xbar
    port_in {i_merger_idle} [expr {$unit_idle + 50}] gdp_payload_merger
    port_in {i_framer_idle} [expr {$unit_idle + 50}] gdp_out_framer
    # PHV ready is a block output
    port_out {o_phv_ready} $block_out $fire_launch
    # Handshake and advance along the ready chain
    port_out {o_phv_fire} $pipe_fire $fire_launch
    port_out {o_advance} $pipe_advance $ready_launch
    # Stage taps feed the decoder and updater logic
    port_out {o_phv_p1* o_phv_p2* o_meta_p1* o_prog_ok_p1} $logic_in
    # Head stage feeds the crossbar, its control through a few gates
    port_out {o_head_valid o_head_phv*} $logic_in
    port_out {o_head_ctrl*} [expr {$flop_out + 50}] {gdp_valid_decoder gdp_pkt_pipe}
    # Idle feeds the status read mux in the register file
    port_out {o_idle} $pipe_idle $idle_launch
  }
  gdp_field_updater {
    # Program table tile read (218 ps) and its wire
    port_in {i_prog[*]} 450 gdp_pnr_tables
    # PHV taps and metadata from the packet pipeline flops
    port_in {i_phv* i_meta*} $flop_out gdp_pkt_pipe
    # Emit bits and growth from the decoder flops
    port_in {i_emitted_p2* i_growth_*} $flop_out gdp_valid_decoder
    # Pipeline advance
    port_in {i_advance} [expr {$pipe_advance + 50}] $ready_launch
    # Scan enable from the block port
    port_in {i_test_enable} $block_in block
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
