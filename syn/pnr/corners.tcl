# Per-corner timing of a routed unit

# Read the current constraints again when asked, stop if they fail
if {[info exists ::env(GDP_SDC)]} {
  if {[catch {read_sdc $::env(GDP_SDC)} message]} {
    puts "corners: $message"
    exit 1
  }
}

# Time data pins only before placement, because the reset net is unbuffered then
if {[info exists ::env(GDP_STAGE)] && $::env(GDP_STAGE) in {synth floorplan}} {
  set reset [get_ports -quiet i_rst_n]
  if {[llength $reset] > 0} {
    set_false_path -from $reset
  }
}

set report [open $::env(GDP_CORNERS_RPT) w]

# Record the worst and total negative slack of each check at each corner
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set worst [worst_slack -$min_max -scene $corner]
    set total [total_negative_slack -$min_max -scene $corner]
    puts $report [format "slack %s %s %.2f %.2f" $corner $check $worst $total]
  }
}

# Count the signal nets that connect pins but carry no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted $unrouted"

# Record the earliest and latest clock arrival at the flops of each corner, the figures the
# SDC assumes for this unit's tree
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -clock [get_clocks core_clock] -scenes $corner
  set latency_text [sta::redirect_string_end]
  set found 0
  foreach line [split $latency_text "\n"] {
    if {[regexp {^\s*(-?[0-9.]+)\s+(-?[0-9.]+)\s+latency$} $line -> early late]} {
      puts $report [format "tree %s %.2f %.2f" $corner $early $late]
      set found 1
      break
    }
  }
  if {!$found} {
    puts "corners: no clock latency at $corner"
  }
}

# Time the enables of the clock gates on their own, the review asks for them after placement
set gates [get_cells -quiet -hierarchical -filter "ref_name =~ ICG*"]
puts $report "gates [llength $gates]"
if {[llength $gates] > 0} {
  set enables [get_pins -of_objects $gates -filter "lib_pin_name == ENA"]
  foreach corner $::env(CORNERS) {
    foreach {check min_max} {setup max hold min} {
      set path [lindex [find_timing_paths -to $enables -path_delay $min_max -scenes $corner \
        -group_path_count 1] 0]
      puts $report [format "gate_enable %s %s %.2f %s" $corner $check \
        [get_property $path slack] [get_full_name [get_property $path startpoint]]]
    }
  }
}

# Count the endpoints that no constraint reaches
sta::redirect_string_begin
check_setup -verbose -unconstrained_endpoints
set unconstrained_text [sta::redirect_string_end]
set unconstrained 0
regexp {There (?:is|are) (\d+) unconstrained endpoint} $unconstrained_text -> unconstrained
puts $report "unconstrained $unconstrained"
puts -nonewline $unconstrained_text

# Collect the register and tile pins whose full name starts with one of the patterns
proc pattern_pins {pins patterns} {
  set found {}
  foreach pin $pins {
    set name [get_full_name $pin]
    foreach pattern $patterns {
      if {[string match "${pattern}*" $name]} {
        lappend found $pin
        break
      }
    }
  }
  return $found
}

# Time each named path, given as "label|from patterns|to patterns" entries separated by
# semicolons, where an empty from pattern takes every start point. A from pattern can also
# name input ports, for a path that starts in a neighbouring unit. A path that finds no pin
# or no timed path is left out, and the report script fails on it.
if {[info exists ::env(GDP_NAMED)] && $::env(GDP_NAMED) ne ""} {
  set tiles [get_cells -quiet -hierarchical -filter "ref_name =~ fakeregfile*"]
  set start_pins [concat [all_registers -clock_pins] \
    [get_pins -quiet -of_objects $tiles -filter "direction == input && is_clock"] \
    [all_inputs]]
  set end_pins [concat [all_registers -data_pins] \
    [get_pins -quiet -of_objects $tiles -filter "direction == input && !is_clock"]]
  foreach entry [split $::env(GDP_NAMED) ";"] {
    lassign [lmap part [split $entry "|"] {string trim $part}] label from_pattern to_pattern
    set to [pattern_pins $end_pins $to_pattern]
    set from {}
    if {$from_pattern ne ""} {
      set from [pattern_pins $start_pins $from_pattern]
    }
    if {[llength $to] == 0 || ($from_pattern ne "" && [llength $from] == 0)} {
      puts "corners: named path $label matches no pin"
      continue
    }
    set range [list -to $to]
    if {$from_pattern ne ""} {
      lappend range -from $from
    }
    foreach corner $::env(CORNERS) {
      foreach {check min_max} {setup max hold min} {
        set path [lindex [find_timing_paths {*}$range -path_delay $min_max -scenes $corner \
          -group_path_count 1] 0]
        if {$path eq ""} {
          puts "corners: named path $label has no $check path at $corner"
          continue
        }
        puts $report [format "named %s %s %.2f %s %s %s" $corner $check \
          [get_property $path slack] [get_full_name [get_property $path startpoint]] \
          [get_full_name [get_property $path endpoint]] $label]
      }
    }
  }
}
close $report

# Keep the worst paths for reading
set paths $::env(GDP_PATHS_RPT)
close [open $paths w]
foreach corner $::env(CORNERS) {
  foreach min_max {max min} {
    report_checks -path_delay $min_max -scenes $corner -format full_clock_expanded \
      -fields {fanout cap slew} >> $paths
    report_checks -path_delay $min_max -scenes $corner -format end -group_path_count 20 >> $paths
  }
}
exit
