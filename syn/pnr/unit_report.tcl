# pass figures of a unit at the end of the flow

set unit_report [open [file join $::env(REPORTS_DIR) 6_unit.rpt] w]

# slack per corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup max hold min} {
    set worst [worst_slack -$side -corner $corner]
    set total [total_negative_slack -$side -corner $corner]
    puts $unit_report [format "slack %s %s worst %.2f tns %.2f" $corner $check $worst $total]
  }
}

# routed nets
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set terms [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $terms < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted_nets
  }
}
puts $unit_report "nets $signal_nets unrouted $unrouted_nets"

# rule check of the drawn layout
# The flow has deleted the blockages of macro_pins.tcl by now, so this check
# also covers the supply stripes that the router did not count against them.
set drawn_file [file join $::env(REPORTS_DIR) 6_drawn_drc.rpt]
drt::check_drc -output_file $drawn_file
set drawn_channel [open $drawn_file r]
set drawn_violations [regexp -all -line {^violation type} [read $drawn_channel]]
close $drawn_channel
puts $unit_report "drawn drc $drawn_violations"

close $unit_report
