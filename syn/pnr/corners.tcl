# Per-corner timing of a routed unit

# Read the current constraints again when asked, stop if they fail
if {[info exists ::env(GDP_SDC)]} {
  if {[catch {read_sdc $::env(GDP_SDC)} message]} {
    puts "corners: $message"
    exit 1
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
close $report

# Keep the worst paths for reading
set paths $::env(GDP_PATHS_RPT)
report_checks -path_delay max -scenes WC -format full_clock_expanded -fields {fanout cap slew} > $paths
report_checks -path_delay min -scenes BC -format full_clock_expanded -fields {fanout cap slew} >> $paths
report_checks -path_delay max -scenes WC -format end -group_path_count 20 >> $paths
report_checks -path_delay min -scenes BC -format end -group_path_count 20 >> $paths
exit
