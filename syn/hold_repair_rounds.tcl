# Hold repair in rounds

# Each call of the hold repair stops with an error once its buffers reach its share of the
# block's cells. A block whose registers or macros take their data straight from the ports can
# need several such shares, so the repair is called again while hold is missed and the last
# round still added buffers. A second attempt names this file as POST_CTS_TCL.
set hold_rounds 4
set block [ord::get_db_block]

for {set round 1} {$round <= $hold_rounds} {incr round} {
  set cells_before [llength [$block getInsts]]

  # Repair up to this round's limit, keeping the buffers of a round that reaches it
  if {[catch {repair_timing -hold -hold_margin 0 -max_buffer_percent 100} message]} {
    puts "hold_repair: round $round stopped: $message"
  }

  set added [expr {[llength [$block getInsts]] - $cells_before}]
  set hold_slack [worst_slack -min]
  puts "hold_repair: round $round added $added cells, worst hold slack $hold_slack"
  if {$hold_slack >= 0 || $added == 0} {
    break
  }
}

# Legalize the added buffers
detailed_placement
check_placement -verbose
