# Unit layout budgets (ps)

set unit $::env(DESIGN_NAME)
current_design $unit

set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port

# Pick this unit's clock tree
# The earliest figure is what the neighbours assume. A unit whose tree comes out earlier meets
# it with hold buffers on its outputs. Maximum delays count from this unit's latest tree, and
# minimum delays from the ideal edge with the earliest tree of the launching units.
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
# flop or tile that captures the path in the next unit takes the uncertainty once for the
# whole path.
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
    error "$::unit: no port matches $ports"
  }
  foreach port $found {
    set name [get_full_name $port]
    if {[lsearch -exact $::budgeted $name] >= 0} {
      error "$::unit: port $name has two budgets"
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

# Fail on a port without a budget
proc check_budgets {} {
  foreach port [concat [all_inputs] [all_outputs]] {
    set name [get_full_name $port]
    if {$name ne "i_clk" && [lsearch -exact $::budgeted $name] < 0} {
      error "$::unit: no budget for port $name"
    }
  }
}

# Common arrival and required times
# A neighbour's flop output arrives at 250 ps, and an output driven by a flop must be valid
# 50 ps before that. The block's own ports keep the block budget of 40 % of the cycle outside.
set flop_out 250
set logic_in 200
set block_in 1250
set block_out 1875
