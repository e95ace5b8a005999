# Unit layout timing repair after CTS

# Repair setup and hold with room for the hold buffers
# Raise the buffer cap to 100 % of the instances, because a wide input from a shallow tree or
# a block port needs more hold buffers than the flow's 20 %. A repair stops with an error at
# its cap, and a second pass then takes what the first one left.
foreach pass {1 2} {
  if {[catch {repair_timing_helper -max_buffer_percent 100} message]} {
    if {![string match "*RSZ-0060*" $message] && ![string match "*Max buffer count*" $message]} {
      error $message
    }
    puts "cts_repair: pass $pass reached its buffer cap"
  }
  if {[worst_slack -min] >= 0} {
    break
  }
}

# Legalize the new buffers
detailed_placement
check_placement -verbose
