# Gerlach-DPRS timing constraints (ps)

current_design $::env(DESIGN_NAME)

set clk_period 3125
set clk_port [get_ports i_clk]
create_clock -name core_clock -period $clk_period $clk_port

# Clock uncertainty
# Setup keeps 80 ps, about 2.5 % of the period, for the PLL's jitter and a sign-off margin.
# Hold keeps 20 ps for the clock skew and jitter that the timing model leaves out.
set_clock_uncertainty -setup 80 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# Leave 40% of the cycle to the neighbours on every port
set io_max [expr {$clk_period * 0.4}]

# Hold every port for 130 ps after the edge, the figure of the interface specification that the
# unit layouts also take. The clocks are ideal before placement, so no hold check is run here.
set io_hold 130

set data_inputs [delete_from_list [all_inputs] $clk_port]
set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_hold -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min [expr {-$io_hold}] -clock core_clock [all_outputs]
