# Gerlach-DPRS timing before placement

foreach lib $::env(GDP_LIBS) {
  read_liberty $lib
}
read_verilog $::env(GDP_NETLIST)
link_design gdp_top
read_sdc $::env(GDP_SDC)

# Time data pins only, because the reset net is unbuffered before placement
set_false_path -from [get_ports i_rst_n]

puts "sta: worst setup paths at the slow corner"
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max -fields {fanout} -digits 1

puts "sta: worst register-to-register paths at the slow corner"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -format end -group_path_count 5
report_wns
report_tns
