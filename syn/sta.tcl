# Gerlach-DPRS timing before placement

foreach lib $::env(GDP_LIBS) {
  read_liberty $lib
}
read_verilog $::env(GDP_NETLIST)
link_design $::env(GDP_TOP)
read_sdc $::env(GDP_SDC)

# Name the start and end of every path found, at once, because the next search frees them
proc port_paths {from to} {
  set names {}
  foreach path [find_timing_paths -from $from -to $to -unconstrained -group_path_count 1000 \
                  -endpoint_path_count 1] {
    lappend names "[get_full_name [get_property $path startpoint]] ->\
      [get_full_name [get_property $path endpoint]]"
  }
  return $names
}

# Check that no input reaches an output but the reset of the four handshakes, before the
# reset is falsed below
set handshakes [get_ports -quiet $::env(GDP_HANDSHAKES)]
set data_inputs [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set other_outputs [delete_from_list [all_outputs] $handshakes]
set through [concat [port_paths $data_inputs [all_outputs]] \
               [port_paths [get_ports i_rst_n] $other_outputs]]

puts "sta: paths from input to output ports"
foreach name $through {
  puts "port to port: $name"
}
if {[llength $through] == 0} {
  puts "sta: no port-to-port path besides the reset of the handshakes"
} else {
  puts "sta: [llength $through] outputs reached from an input port"
}

# Time data pins only, because the reset net is unbuffered before placement
set_false_path -from [get_ports i_rst_n]

puts "sta: worst setup paths at the slow corner"
report_checks -path_delay max -group_path_count 5 -format end
report_checks -path_delay max -fields {fanout} -digits 1

puts "sta: worst register-to-register paths at the slow corner"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -format end -group_path_count 5

# Sum up setup slack
set setup_worst [worst_slack -max]
set setup_total [total_negative_slack -max]
puts [format "sta: setup worst %.1f ps total %.1f ps" $setup_worst $setup_total]

# Collect the register pins whose full name starts with a prefix
proc prefix_pins {pins prefix} {
  set found {}
  foreach pin $pins {
    if {[string match "${prefix}*" [get_full_name $pin]]} {
      lappend found $pin
    }
  }
  return $found
}

# Report the worst path into each unit's registers
if {[info exists ::env(GDP_UNITS)] && $::env(GDP_UNITS) ne ""} {
  set data_pins [all_registers -data_pins]
  foreach unit $::env(GDP_UNITS) {
    puts "sta: worst path into the registers of $unit"
    report_checks -path_delay max -to [prefix_pins $data_pins $unit] -format end \
      -group_path_count 1
  }
}

# Report both cycles of a lookup, into and out of the TCAM's port registers
if {[info exists ::env(GDP_LOOKUP)] && $::env(GDP_LOOKUP) ne ""} {
  set port_d [prefix_pins [all_registers -data_pins] $::env(GDP_LOOKUP)]
  set port_ck [prefix_pins [all_registers -clock_pins] $::env(GDP_LOOKUP)]
  puts "sta: lookup compare cycle, into the TCAM port registers"
  report_checks -path_delay max -to $port_d -digits 1
  puts "sta: lookup resolve cycle, from the TCAM port registers"
  report_checks -path_delay max -from $port_ck -digits 1
}


# Report the worst path of each named group, given as "label|from pattern|to pattern" entries
# separated by semicolons. A pattern matches the full pin names of the register and RAM tile
# pins, and an empty from pattern takes every start point.
if {[info exists ::env(GDP_NAMED)] && $::env(GDP_NAMED) ne ""} {
  set macro_cells [get_cells -hierarchical -filter "ref_name =~ fakeregfile*"]
  set macro_in [get_pins -of_objects $macro_cells -filter "direction == input"]
  set end_pins [concat [all_registers -data_pins] $macro_in]
  set start_pins [concat [all_registers -clock_pins] \
                    [get_pins -of_objects $macro_cells -filter "direction == output"]]
  foreach entry [split $::env(GDP_NAMED) ";"] {
    lassign [lmap part [split $entry "|"] {string trim $part}] label from_pattern to_pattern
    set to [prefix_pins $end_pins $to_pattern]
    if {[llength $to] == 0} {
      puts "sta: named path $label: no end point matches $to_pattern"
      exit 1
    }
    puts "sta: named path $label"
    if {$from_pattern eq ""} {
      report_checks -path_delay max -to $to -digits 1
    } else {
      set from [prefix_pins $start_pins $from_pattern]
      if {[llength $from] == 0} {
        puts "sta: named path $label: no start point matches $from_pattern"
        exit 1
      }
      report_checks -path_delay max -from $from -to $to -digits 1
    }
  }
}

# Fail on negative setup slack
# Judge the slack only after the last report, so a failing run still logs every path. An
# infinite worst slack means that no path was constrained, so it fails too.
if {$setup_worst > 1e9} {
  puts "sta: no constrained setup path"
  exit 1
}
if {$setup_worst < 0 || $setup_total < 0} {
  puts "sta: negative setup slack at the slow corner"
  exit 1
}
