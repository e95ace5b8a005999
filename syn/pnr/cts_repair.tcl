# Unit layout timing repair after CTS

# Repair setup and hold with room for the hold buffers
# Every unit input holds from the earliest launching tree at BC, in the WC scene too, so a wide
# input from a shallow tree or from a block port can take more hold buffers than the flow's
# cap of 20 % of the instances. A repair stops with an error at its cap, so a second pass
# takes what the first one left.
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
