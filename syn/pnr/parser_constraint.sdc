# Parser unit layout constraints (ps)

# Keep the period in this file, because the flow reads ABC's delay target from it
set clk_period 3125

# Clock trees of the units after CTS (latest flop at WC, earliest at BC)
# Each latest figure is the one of the deparser or stage unit with the nearest count of gated
# flops, and the earliest is 45 % of it, rounded down to 10 ps.
#   gdp_prs_ingress   5,894 gated flops, from gdp_ma_out (3,738)
#   gdp_prs_stage     4,868 gated flops, from gdp_ma_out
#   gdp_prs_tcam      11,064 gated flops, from gdp_ma_ingress (11,218)
#   gdp_prs_extract   4,280 gated flops, from gdp_ma_out
#   gdp_prs_csum      no gated flop, from gdp_ma_apb_regs (none, and no tile)
#   gdp_prs_out       3,584 gated flops, from gdp_ma_out
#   gdp_prs_apb_regs  no gated flop, from gdp_ma_apb_regs
set trees {
  gdp_prs_ingress {350 150}
  gdp_prs_stage {350 150}
  gdp_prs_tcam {480 210}
  gdp_prs_extract {350 150}
  gdp_prs_csum {300 130}
  gdp_prs_out {350 150}
  gdp_prs_apb_regs {300 130}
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

# Phase and advance
# The busy flags are one OR of flops each. The ingress ORs them into its phase select, and the
# output buffer takes advance from extraction's PHV valid flop and its own entry flops. Phase
# and advance reach every unit of the pipeline, so their wire and buffers get 150 ps.
set busy_out 300
set phase_out 700
set phase_in 850
set advance_out 400
set advance_in 550

# Hand-off from the ingress
# The window is a two-way select of the capture buffers, the window valid follows the phase,
# and the initial state passes the phase and the sampled START into 387 bits.
set window_out 450
set handoff_out 850
set init_out 1050

# Lookup, split at the TCAM ports
# Compare cycle: the stage selects the key bytes out of the window behind the phase, and the
# TCAM compares them with 64 entries into its match registers. Resolve cycle: the TCAM takes
# the lowest match and its action out of the match registers, and the stage sums the header
# end and applies the action to the state, which the next stage or extraction loads.
set key_out 1850
set action_out 800
set resolve_out 2000

# Extraction, checksum and readback
# The checksum start follows the phase. The checksum's valid is its last flop and advance,
# and its sum is a 16-bit end-around carry add of two flop rows. The readback entry is a
# 64-way select behind the register file's index flops.
set start_out 1050
set csum_valid_out 750
set sum_out 1000
set read_out 1000

# Status and events
# Old generation flags and idle feed only the STATUS read mux. Events follow the block's
# stream valid or PHV ready, and the register file adds them into its 32-bit counters in the
# rest of the cycle.
set status_out 1000
set event_out 1800

# Launches passed through logic
# The phase takes the busy flags of the stages, extraction and checksum, so the window valid,
# the key, the checksum start and everything after the phase can change as early as any of
# them. The resolved state adds the TCAM, and the initial state the register file's START.
# A stage's state input takes both, because stage 1 loads the initial state.
set phase_launch {gdp_prs_ingress gdp_prs_stage gdp_prs_extract gdp_prs_csum}
set advance_launch {gdp_prs_extract gdp_prs_out}
set resolve_launch [concat $phase_launch gdp_prs_tcam]
set init_launch [concat $phase_launch gdp_prs_apb_regs]
set state_launch [concat $resolve_launch gdp_prs_apb_regs]
set csum_valid_launch [concat $advance_launch gdp_prs_csum]

switch $unit {
  gdp_prs_ingress {
    # Packet streams, reset and scan enable from the block ports
    port_in {i_s_tvalid i_s_tdata[*] i_s_tkeep[*] i_s_tlast i_s_tuser i_m_tready} $block_in block
    port_in {i_rst_n i_test_enable} $block_in block
    # Settings from register-file flops
    port_in {i_enable i_start[*] i_default_prog[*] i_error_prog[*]} $flop_out gdp_prs_apb_regs
    # Busy flags into the phase
    port_in {i_stage_busy[*]} [expr {$busy_out + $wire}] gdp_prs_stage
    port_in {i_extract_busy} [expr {$busy_out + $wire}] gdp_prs_extract
    port_in {i_csum_busy} [expr {$busy_out + $wire}] gdp_prs_csum
    # Advance from the output buffer
    port_in {i_advance} $advance_in $advance_launch
    # Stream ready and valid are block outputs, gated by the reset
    port_out {o_s_tready o_m_tvalid} $block_out {block gdp_prs_ingress}
    port_out {o_m_tdata[*] o_m_tkeep[*] o_m_tlast o_m_tuser} $block_out
    # Phase to every unit
    port_out {o_phase[*]} $phase_out $phase_launch
    # Hand-off to stage 1
    port_out {o_win[*]} $window_out
    port_out {o_win_valid} $handoff_out $phase_launch
    port_out {o_init[*]} $init_out $init_launch
    # Status and the first-beat event to the register file
    port_out {o_idle} $status_out
    port_out {o_old_gen} $status_out {gdp_prs_ingress gdp_prs_apb_regs}
    port_out {o_pkt_in} $event_out {block gdp_prs_ingress}
  }
  gdp_prs_stage {
    # Reset and scan enable from the block ports
    port_in {i_rst_n i_test_enable} $block_in block
    # Phase and advance
    port_in {i_phase[*]} $phase_in $phase_launch
    port_in {i_advance} $advance_in $advance_launch
    # Generation from a register-file flop
    port_in {i_start_gen} $flop_out gdp_prs_apb_regs
    # Windows from the capture select in stage 1, from the stage before's flops later
    port_in {i_win_x[*] i_win_y[*]} [expr {$window_out + $wire}] {gdp_prs_ingress gdp_prs_stage}
    port_in {i_win_x_valid i_win_y_valid} [expr {$handoff_out + $wire}] $phase_launch
    # State from the ingress's initial state or the stage before's resolve
    port_in {i_in[*]} [expr {$resolve_out + $wire}] $state_launch
    # Winning entry from the TCAM
    port_in {i_hit i_action[*]} [expr {$action_out + $wire}] gdp_prs_tcam
    # Key into the TCAM's compare
    port_out {o_key[*]} $key_out $phase_launch
    # Resolved state into the next stage or extraction
    port_out {o_out[*]} $resolve_out $resolve_launch
    # Windows, their valid bits and the X state are flops
    port_out {o_win_x[*] o_win_y[*] o_win_x_valid o_win_y_valid o_state_x[*]} $logic_in
    # Busy and old generation flags
    port_out {o_busy} $busy_out
    port_out {o_old_gen} $status_out {gdp_prs_stage gdp_prs_apb_regs}
  }
  gdp_prs_tcam {
    # Reset and scan enable from the block ports
    port_in {i_rst_n i_test_enable} $block_in block
    # Advance holds the match registers
    port_in {i_advance} $advance_in $advance_launch
    # Keys from the stages' compare
    port_in {i_key[*]} [expr {$key_out + $wire}] $phase_launch
    # Commit and readback from register-file flops
    port_in {i_commit i_commit_idx[*] i_commit_entry[*] i_read_idx[*]} $flop_out gdp_prs_apb_regs
    # Winning entry of each port
    port_out {o_hit[*] o_action[*]} $action_out
    # Readback entry
    port_out {o_read_entry[*]} $read_out {gdp_prs_tcam gdp_prs_apb_regs}
  }
  gdp_prs_extract {
    # Reset and scan enable from the block ports
    port_in {i_rst_n i_test_enable} $block_in block
    # Phase and advance
    port_in {i_phase[*]} $phase_in $phase_launch
    port_in {i_advance} $advance_in $advance_launch
    # Windows, their valid bits and the X headers from the last stage's flops
    port_in {i_win_x[*] i_win_y[*] i_win_x_valid i_win_y_valid i_x_hdrs[*]} $flop_out gdp_prs_stage
    # Resolved state from the last stage
    port_in {i_in[*]} [expr {$resolve_out + $wire}] $resolve_launch
    # Window, state, PHV and metadata are flops
    port_out {o_win[*] o_state[*] o_phv_valid o_phv[*] o_info[*]} $logic_in
    # Checksum start follows the phase
    port_out {o_csum_start} $start_out $phase_launch
    port_out {o_busy} $busy_out
  }
  gdp_prs_csum {
    # Reset from the block port
    port_in {i_rst_n} $block_in block
    # Start, advance, and the window and state from extraction's flops
    port_in {i_start} [expr {$start_out + $wire}] $phase_launch
    port_in {i_advance} $advance_in $advance_launch
    port_in {i_win[*] i_state[*]} $flop_out gdp_prs_extract
    # Result to the output buffer
    port_out {o_valid} $csum_valid_out $csum_valid_launch
    port_out {o_csum[*]} $sum_out
    port_out {o_busy} $busy_out
  }
  gdp_prs_out {
    # PHV ready, reset and scan enable from the block ports
    port_in {i_phv_ready i_rst_n i_test_enable} $block_in block
    # PHV and metadata from extraction's flops
    port_in {i_phv_valid i_phv[*] i_info[*]} $flop_out gdp_prs_extract
    # Checksum result
    port_in {i_csum_valid} [expr {$csum_valid_out + $wire}] $csum_valid_launch
    port_in {i_csum[*]} [expr {$sum_out + $wire}] gdp_prs_csum
    # PHV port is a block output, the valid gated by the reset
    port_out {o_phv_data[*] o_phv_bitmap[*] o_phv_prog[*] o_phv_offset[*] o_phv_l4_csum[*] \
      o_phv_l4_sum[*] o_phv_error o_phv_cause[*]} $block_out
    port_out {o_phv_valid} $block_out {block gdp_prs_out}
    # Advance to every unit
    port_out {o_advance} $advance_out $advance_launch
    # Events follow the PHV ready
    port_out {o_event[*]} $event_out {block gdp_prs_out}
    port_out {o_busy} $busy_out
  }
  gdp_prs_apb_regs {
    # APB and reset from the block ports
    port_in {i_psel i_penable i_pwrite i_paddr[*] i_pwdata[*] i_pstrb[*] i_pprot[*] i_rst_n} \
      $block_in block
    # Readback entry from the TCAM
    port_in {i_read_entry[*]} [expr {$read_out + $wire}] {gdp_prs_tcam gdp_prs_apb_regs}
    # Busy flags
    port_in {i_stage_busy[*]} [expr {$busy_out + $wire}] gdp_prs_stage
    port_in {i_extract_busy} [expr {$busy_out + $wire}] gdp_prs_extract
    port_in {i_csum_busy} [expr {$busy_out + $wire}] gdp_prs_csum
    port_in {i_out_busy} [expr {$busy_out + $wire}] gdp_prs_out
    # Idle and old generation flags
    port_in {i_ingress_idle} [expr {$status_out + $wire}] gdp_prs_ingress
    port_in {i_ingress_old_gen} [expr {$status_out + $wire}] {gdp_prs_ingress gdp_prs_apb_regs}
    port_in {i_old_gen[*]} [expr {$status_out + $wire}] {gdp_prs_stage gdp_prs_apb_regs}
    # Events into the counters and ERR_STATUS
    port_in {i_pkt_in} [expr {$event_out + $wire}] {block gdp_prs_ingress}
    port_in {i_phv_event[*]} [expr {$event_out + $wire}] {block gdp_prs_out}
    # APB response is a block output, the ready gated by the reset
    port_out {o_prdata[*] o_pslverr} $block_out
    port_out {o_pready} $block_out {block gdp_prs_apb_regs}
    # Settings, commit and readback index are flops
    port_out {o_enable o_start[*] o_default_prog[*] o_error_prog[*] o_commit o_commit_idx[*] \
      o_commit_entry[*] o_read_idx[*]} $logic_in
  }
  default {
    error "parser_constraint.sdc: no port budgets for $unit"
  }
}

# Check that every port has a budget
check_budgets
