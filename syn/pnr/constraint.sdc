# Gerlach-DPRS unit layout constraints (ps)

# Keep the period in this file, because the flow reads ABC's delay target from it
set clk_period 3125

# Clock trees of the units after CTS (latest flop at WC, earliest at BC)
set trees {
  gdp_valid_decoder {300 130}
  gdp_hdr_xbar {450 200}
  gdp_payload_merger {350 150}
  gdp_out_framer {250 110}
  gdp_pnr_tables {350 150}
  gdp_pkt_pipe {480 210}
  gdp_field_updater {350 150}
}

# Shared procedures and figures
# The flow also reads a copy of this file from its results folder, and then finds budgets.tcl
# next to SDC_FILE.
set budget_file [file join [file dirname [info script]] budgets.tcl]
if {![file exists $budget_file]} {
  set budget_file [file join [file dirname $::env(SDC_FILE)] budgets.tcl]
}
source $budget_file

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
check_budgets
