# worst slack of each corner and nets left without wires, read by pnr/report.py
set channel [open $::env(REPORTS_DIR)/6_pnr_checks.rpt w]
foreach corner $::env(CORNERS) {
  set setup [worst_slack -max -corner $corner]
  set hold [worst_slack -min -corner $corner]
  puts $channel "corner $corner setup [format %.1f $setup] hold [format %.1f $hold]"
}

# a signal net that joins two pins or more must have a wire
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}
puts $channel "nets routed $routed unrouted $unrouted"

# buffers that hold repair inserted, which it names hold<n>
set hold_buffers 0
set cells 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] || [$master isFiller]} {
    continue
  }
  incr cells
  if {[string match "hold*" [$inst getName]]} {
    incr hold_buffers
  }
}
puts $channel "cells $cells hold_buffers $hold_buffers"
close $channel

# clock insertion delay and skew of each corner, read by the designer to set
# the unit's PNR_CLOCK_LATENCY. Without -corner the report mixes the fast
# corner's earliest leaf with the slow corner's latest.
set latency_report $::env(REPORTS_DIR)/6_clock_latency.rpt
close [open $latency_report w]
foreach corner $::env(CORNERS) {
  set channel [open $latency_report a]
  puts $channel "corner $corner"
  close $channel
  report_clock_latency -clocks clk -corner $corner >> $latency_report
}
