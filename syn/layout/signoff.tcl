# Sign-off figures of the final layout, read by syn/layout/report.py

set signoff [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set fh [open $signoff w]

# Routed nets
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $fh "signal_nets $signal_nets"
puts $fh "unrouted_nets $unrouted_nets"
close $fh

# Worst paths at each corner, setup and hold
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -scenes $corner -path_delay $delay -group_path_count 100 -endpoint_path_count 1 \
      -sort_by_slack -format summary > [file join $::env(REPORTS_DIR) 6_paths_${corner}_${delay}.rpt]
  }
}

# Clock arrival at the registers at each corner, for the skew between units
foreach corner $::env(CORNERS) {
  report_clock_latency -clock clk -scenes $corner -digits 1 > [file join $::env(REPORTS_DIR) 6_clock_${corner}.rpt]
}
