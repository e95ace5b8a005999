# Match-action stage unit layout constraints (ps)

# Keep the period in this file, because the flow reads ABC's delay target from it
set clk_period 3125

# Clock trees of the units after CTS (latest flop at WC, earliest at BC)
# The latest figures are the deparser's units with the nearest count of gated flops and tiles,
# and the earliest are 45 % of them, rounded down to 10 ps.
set trees {
  gdp_ma_ingress {480 210}
  gdp_ma_key {300 130}
  gdp_ma_match {350 150}
  gdp_ma_salu {300 130}
  gdp_ma_action {350 150}
  gdp_ma_out {350 150}
  gdp_ma_apb_regs {300 130}
}

# Shared procedures and figures
# The flow also reads a copy of this file from its results folder, and then finds budgets.tcl
# next to SDC_FILE.
set budget_file [file join [file dirname [info script]] budgets.tcl]
if {![file exists $budget_file]} {
  set budget_file [file join [file dirname $::env(SDC_FILE)] budgets.tcl]
}
source $budget_file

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
# Done pulses follow the register file's request and advance through two or three gates. Events and the busy flags feed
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

# Launches passed through logic
# Advance comes from the output buffer's tail flop, and the clear sweep ORs the register
# file's CLEAR flop into the salu's. The modified PHV passes the salu's results and the
# ingress's carried PHV, and the ingress's busy flag and events follow the block's PHV valid.
set advance_launch {gdp_ma_out}
set clearing_launch {gdp_ma_apb_regs gdp_ma_salu}
set out_phv_launch {gdp_ma_action gdp_ma_salu gdp_ma_ingress}
set handshake_launch {block gdp_ma_ingress gdp_ma_out}

switch $unit {
  gdp_ma_ingress {
    # PHV port, reset and scan enable from the block ports
    port_in {i_phv_* i_rst_n i_test_enable} $block_in block
    # Advance from the output buffer
    port_in {i_advance} $advance_in $advance_launch
    # Settings, banks and the register access from register-file flops
    port_in {i_enable i_active_bank i_cfg* i_ra_busy i_ra_write} $flop_out gdp_ma_apb_regs
    # Clear sweep from the salu
    port_in {i_clearing} [expr {$clearing_out + $wire}] $clearing_launch
    # PHV ready is a block output
    port_out {o_phv_ready} $block_out $handshake_launch
    # Slots and the PHV copies are flops
    port_out {o_slot* o_sel_phv* o_carry_phv* o_carry_meta*} $logic_in
    # Skid head into the key's container selects
    port_out {o_key_phv*} $key_phv_out
    # Busy flags and events feed the register file
    port_out {o_busy} $ingress_busy_out $handshake_launch
    port_out {o_bank_busy*} $bank_busy_out
    port_out {o_ev_*} $event_out $handshake_launch
  }
  gdp_ma_key {
    # Reset and scan enable from the block ports
    port_in {i_rst_n i_test_enable} $block_in block
    # Advance and slots
    port_in {i_advance} $advance_in $advance_launch
    port_in {i_slot*} $slot_in gdp_ma_ingress
    # Skid head from the ingress
    port_in {i_phv*} [expr {$key_phv_out + $wire}] gdp_ma_ingress
    # Banks from register-file flops
    port_in {i_cfg*} $flop_out gdp_ma_apb_regs
    # Key and hashes are flops
    port_out {o_match_key* o_row_hash* o_reg_hash*} $logic_in
  }
  gdp_ma_match {
    # Reset and scan enable from the block ports
    port_in {i_rst_n i_test_enable} $block_in block
    # Advance and slots
    port_in {i_advance} $advance_in $advance_launch
    port_in {i_slot*} $slot_in gdp_ma_ingress
    # Key and row hashes from the key unit's flops
    port_in {i_match_key* i_row_hash*} $flop_out gdp_ma_key
    # Banks and row requests from register-file flops
    port_in {i_cfg* i_row_req i_row_readback i_row_way i_row_index* i_row_entry* i_row_valid*} \
      $flop_out gdp_ma_apb_regs
    # Lookup result is a flop
    port_out {o_action* o_row_rd_valid*} $logic_in
    # Readback entry selects between the way tiles
    port_out {o_row_rd_entry*} $tile_select_out
    # Done pulse and events to the register file
    port_out {o_row_done} $done_out {gdp_ma_apb_regs gdp_ma_out gdp_ma_match}
    port_out {o_ev_*} $event_out {gdp_ma_out gdp_ma_match}
  }
  gdp_ma_salu {
    # Reset and scan enable from the block ports
    port_in {i_rst_n i_test_enable} $block_in block
    # Advance and slots
    port_in {i_advance} $advance_in $advance_launch
    port_in {i_slot*} $slot_in gdp_ma_ingress
    # Register hashes, action data, operand PHV, register access and CLEAR from flops
    port_in {i_reg_hash*} $flop_out gdp_ma_key
    port_in {i_action_data*} $flop_out gdp_ma_match
    port_in {i_instr_apply} $flop_out gdp_ma_action
    port_in {i_sel_phv*} $flop_out gdp_ma_ingress
    port_in {i_ra_req* i_clear} $flop_out gdp_ma_apb_regs
    # Instructions from the action tiles through their hold select
    port_in {i_instr[*]} [expr {$tile_select_out + $wire}] gdp_ma_action
    # Results and the register access answer are flops
    port_out {o_salu_out* o_ra_done o_ra_rdata*} $logic_in
    # Clear sweep to the ingress and the register file
    port_out {o_clearing} $clearing_out $clearing_launch
  }
  gdp_ma_action {
    # Reset and scan enable from the block ports
    port_in {i_rst_n i_test_enable} $block_in block
    # Advance and slots
    port_in {i_advance} $advance_in $advance_launch
    port_in {i_slot*} $slot_in gdp_ma_ingress
    # Action number and data, table access, PHV copies and stateful outputs from flops
    port_in {i_action[*] i_action_data*} $flop_out gdp_ma_match
    port_in {i_act_*} $flop_out gdp_ma_apb_regs
    port_in {i_sel_phv* i_carry_*} $flop_out gdp_ma_ingress
    port_in {i_salu_out*} $flop_out gdp_ma_salu
    # Readback word is the tile output, the instructions pass the hold select
    port_out {o_act_rd_word*} $tile_out
    port_out {o_instr[*]} $tile_select_out
    port_out {o_instr_apply o_act_rd_valid} $logic_in
    # Done pulse and events to the register file
    port_out {o_act_read_done} $done_out {gdp_ma_apb_regs gdp_ma_out gdp_ma_action}
    port_out {o_ev_*} $event_out {gdp_ma_out gdp_ma_action}
    # Modified PHV into the output buffer, which passes the stateful outputs and the carried
    # PHV through
    port_out {o_out_valid} $out_valid_out
    port_out {o_out_phv* o_out_meta*} $out_phv_out $out_phv_launch
  }
  gdp_ma_out {
    # PHV ready, reset and scan enable from the block ports
    port_in {i_phv_ready i_rst_n i_test_enable} $block_in block
    # Modified PHV from the action unit
    port_in {i_valid} [expr {$out_valid_out + $wire}] gdp_ma_action
    port_in {i_phv[*] i_meta[*]} [expr {$out_phv_out + $wire}] $out_phv_launch
    # PHV port is a block output, the valid gated by the reset
    port_out {o_phv_data* o_phv_bitmap* o_phv_prog* o_phv_offset* o_phv_l4_* o_phv_error} \
      $block_out
    port_out {o_phv_valid} $block_out {block gdp_ma_out}
    # Advance and busy come from the occupancy flops
    port_out {o_advance} $advance_out
    port_out {o_busy} $logic_in
  }
  gdp_ma_apb_regs {
    # APB and reset from the block ports
    port_in {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot* i_rst_n} \
      $block_in block
    # Answers from flops
    port_in {i_act_rd_valid} $flop_out gdp_ma_action
    port_in {i_row_rd_valid*} $flop_out gdp_ma_match
    port_in {i_ra_done i_ra_rdata*} $flop_out gdp_ma_salu
    port_in {i_out_busy} $flop_out gdp_ma_out
    # Readback data from the tiles
    port_in {i_act_rd_word*} [expr {$tile_out + $wire}] gdp_ma_action
    port_in {i_row_rd_entry*} [expr {$tile_select_out + $wire}] gdp_ma_match
    # Done pulses, busy flags, events and the clear sweep
    port_in {i_act_read_done} [expr {$done_out + $wire}] {gdp_ma_apb_regs gdp_ma_out gdp_ma_action}
    port_in {i_row_done} [expr {$done_out + $wire}] {gdp_ma_apb_regs gdp_ma_out gdp_ma_match}
    port_in {i_ingress_busy} [expr {$ingress_busy_out + $wire}] $handshake_launch
    port_in {i_bank_busy*} [expr {$bank_busy_out + $wire}] gdp_ma_ingress
    port_in {i_ev_*} [expr {$event_out + $wire}] \
      [concat $handshake_launch gdp_ma_match gdp_ma_action]
    port_in {i_clearing} [expr {$clearing_out + $wire}] $clearing_launch
    # APB response is a block output, the ready gated by the reset
    port_out {o_prdata* o_pslverr} $block_out
    port_out {o_pready} $block_out {block gdp_ma_apb_regs}
    # Settings, banks, staging and requests are flops
    port_out {o_enable o_active_bank o_cfg* o_clear o_act_* o_row_* o_ra_*} $logic_in
  }
  default {
    error "ma_constraint.sdc: no port budgets for $unit"
  }
}

# Check that every port has a budget
check_budgets
