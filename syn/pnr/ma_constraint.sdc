# Match-action stage unit layout constraints (ps)

set unit $::env(DESIGN_NAME)
current_design $unit

set clk_period 3125
set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port

# Clock tree delay of each unit at WC
# Each figure is the measured tree of the deparser unit with the nearest count of gated flops
# and tiles. The output buffer's tree came out at about 288 ps after CTS. A neighbour's flop
# is taken to be clocked with this unit's own figure, as in the deparser.
set tree_latency [dict get {
  gdp_ma_ingress 480
  gdp_ma_key 300
  gdp_ma_match 350
  gdp_ma_salu 300
  gdp_ma_action 350
  gdp_ma_out 350
  gdp_ma_apb_regs 300
} $unit]

# Launch the inputs from a virtual clock that carries the tree delay
create_clock -name io_clock -period $clk_period
set_clock_latency -source $tree_latency [get_clocks io_clock]

# Clock uncertainty
# Setup keeps 80 ps, about 2.5 % of the period, for the PLL's jitter and a sign-off margin.
# Hold keeps 20 ps for the clock skew and jitter that the timing model leaves out.
# Only the flops' clock carries it. An output port is a budget point inside the cycle, and the
# flop or tile that captures the path in the next unit takes the uncertainty once for the
# whole path.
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
    error "ma_constraint.sdc: no port matches $ports"
  }
  foreach port $found {
    set name [get_full_name $port]
    if {[lsearch -exact $::budgeted $name] >= 0} {
      error "ma_constraint.sdc: port $name has two budgets"
    }
    lappend ::budgeted $name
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
# A neighbour's flop output arrives at 250 ps, and an output driven by a flop must be valid
# 50 ps before that. The block's own ports keep the block budget of 40 % of the cycle
# outside.
set flop_out 250
set logic_in 200
set block_in 1250
set block_out 1875

# Wire between units
set wire 50

# Advance and slots
# The output buffer drives advance from its tail flop through an inverter, and the ingress
# drives the slot vector from flops. Both reach every other unit of the stage, so their wire
# and buffers get 150 ps instead of 50.
set advance_out 250
set advance_in 400
set slot_in 350

# Tile reads
# A tile answers 218 ps after its clock. An output straight from a tile must be valid by
# 400 ps, and one that passes a two-way select of the tile and a hold register by 450 ps.
set tile_out 400
set tile_select_out 450

# Skid head, whose read pointer selects between the two entries in 1,792 muxes
set key_phv_out 400

# Sideband to the register file
# Done pulses follow advance through two or three gates. Events and the busy flags feed
# counters, error bits and the CLEAR check, which need well under a cycle after them.
set done_out 700
set event_out 1200
set bank_busy_out 600

# Ingress busy follows the PHV handshake, whose valid comes from the block port
set ingress_busy_out 1700

# Clear sweep, the salu ORs the CLEAR pulse from a register-file flop into its own flop
set clearing_out 400

# Modified PHV
# The action unit adds a stateful output to a container (a 32-bit add, about 1.1 ns at WC)
# and merges four results into the PHV. The output buffer only selects between its tail and
# the input before its flops.
set out_phv_out 2200
set out_valid_out 600

switch $unit {
  gdp_ma_ingress {
    # PHV port, reset and scan enable from the block ports
    port_in {i_phv_* i_rst_n i_test_enable} $block_in
    # Advance from the output buffer
    port_in {i_advance} $advance_in
    # Settings, banks and the register access from register-file flops
    port_in {i_enable i_active_bank i_cfg* i_ra_busy i_ra_write} $flop_out
    # Clear sweep from the salu
    port_in {i_clearing} [expr {$clearing_out + $wire}]
    # PHV ready is a block output
    port_out {o_phv_ready} $block_out
    # Slots and the PHV copies are flops
    port_out {o_slot* o_sel_phv* o_carry_phv* o_carry_meta*} $logic_in
    # Skid head into the key's container selects
    port_out {o_key_phv*} $key_phv_out
    # Busy flags and events feed the register file
    port_out {o_busy} $ingress_busy_out
    port_out {o_bank_busy*} $bank_busy_out
    port_out {o_ev_*} $event_out
  }
  gdp_ma_key {
    # Reset and scan enable from the block ports
    port_in {i_rst_n i_test_enable} $block_in
    # Advance and slots
    port_in {i_advance} $advance_in
    port_in {i_slot*} $slot_in
    # Skid head from the ingress
    port_in {i_phv*} [expr {$key_phv_out + $wire}]
    # Banks from register-file flops
    port_in {i_cfg*} $flop_out
    # Key and hashes are flops
    port_out {o_match_key* o_row_hash* o_reg_hash*} $logic_in
  }
  gdp_ma_match {
    # Reset and scan enable from the block ports
    port_in {i_rst_n i_test_enable} $block_in
    # Advance and slots
    port_in {i_advance} $advance_in
    port_in {i_slot*} $slot_in
    # Key, row hashes, banks and row requests from flops
    port_in {i_cfg* i_match_key* i_row_hash* i_row_req i_row_readback i_row_way i_row_index*
      i_row_entry* i_row_valid*} $flop_out
    # Lookup result is a flop
    port_out {o_action* o_row_rd_valid*} $logic_in
    # Readback entry selects between the way tiles
    port_out {o_row_rd_entry*} $tile_select_out
    # Done pulse and events to the register file
    port_out {o_row_done} $done_out
    port_out {o_ev_*} $event_out
  }
  gdp_ma_salu {
    # Reset and scan enable from the block ports
    port_in {i_rst_n i_test_enable} $block_in
    # Advance and slots
    port_in {i_advance} $advance_in
    port_in {i_slot*} $slot_in
    # Register hashes, action data, operand PHV, register access and CLEAR from flops
    port_in {i_reg_hash* i_action_data* i_instr_apply i_sel_phv* i_ra_req* i_clear} $flop_out
    # Instructions from the action tiles through their hold select
    port_in {i_instr[*]} [expr {$tile_select_out + $wire}]
    # Results and the register access answer are flops
    port_out {o_salu_out* o_ra_done o_ra_rdata*} $logic_in
    # Clear sweep to the ingress and the register file
    port_out {o_clearing} $clearing_out
  }
  gdp_ma_action {
    # Reset and scan enable from the block ports
    port_in {i_rst_n i_test_enable} $block_in
    # Advance and slots
    port_in {i_advance} $advance_in
    port_in {i_slot*} $slot_in
    # Action number and data, table access, PHV copies and stateful outputs from flops
    port_in {i_action[*] i_action_data* i_act_* i_sel_phv* i_carry_* i_salu_out*} \
      $flop_out
    # Readback word is the tile output, the instructions pass the hold select
    port_out {o_act_rd_word*} $tile_out
    port_out {o_instr[*]} $tile_select_out
    port_out {o_instr_apply o_act_rd_valid} $logic_in
    # Done pulse and events to the register file
    port_out {o_act_read_done} $done_out
    port_out {o_ev_*} $event_out
    # Modified PHV into the output buffer
    port_out {o_out_valid} $out_valid_out
    port_out {o_out_phv* o_out_meta*} $out_phv_out
  }
  gdp_ma_out {
    # PHV ready, reset and scan enable from the block ports
    port_in {i_phv_ready i_rst_n i_test_enable} $block_in
    # Modified PHV from the action unit
    port_in {i_valid} [expr {$out_valid_out + $wire}]
    port_in {i_phv[*] i_meta[*]} [expr {$out_phv_out + $wire}]
    # PHV port is a block output
    port_out {o_phv_*} $block_out
    # Advance and busy come from the occupancy flops
    port_out {o_advance} $advance_out
    port_out {o_busy} $logic_in
  }
  gdp_ma_apb_regs {
    # APB and reset from the block ports
    port_in {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot* i_rst_n} $block_in
    # Answers from flops
    port_in {i_act_rd_valid i_row_rd_valid* i_ra_done i_ra_rdata* i_out_busy} $flop_out
    # Readback data from the tiles
    port_in {i_act_rd_word*} [expr {$tile_out + $wire}]
    port_in {i_row_rd_entry*} [expr {$tile_select_out + $wire}]
    # Done pulses, busy flags, events and the clear sweep
    port_in {i_act_read_done i_row_done} [expr {$done_out + $wire}]
    port_in {i_ingress_busy} [expr {$ingress_busy_out + $wire}]
    port_in {i_bank_busy*} [expr {$bank_busy_out + $wire}]
    port_in {i_ev_*} [expr {$event_out + $wire}]
    port_in {i_clearing} [expr {$clearing_out + $wire}]
    # APB response is a block output
    port_out {o_prdata* o_pready o_pslverr} $block_out
    # Settings, banks, staging and requests are flops
    port_out {o_enable o_active_bank o_cfg* o_clear o_act_* o_row_* o_ra_*} $logic_in
  }
  default {
    error "ma_constraint.sdc: no port budgets for $unit"
  }
}

# Check that every port has a budget
foreach port [concat [all_inputs] [all_outputs]] {
  set name [get_full_name $port]
  if {$name ne "i_clk" && [lsearch -exact $::budgeted $name] < 0} {
    error "ma_constraint.sdc: no budget for port $name"
  }
}
