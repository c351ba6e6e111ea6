set report_file [file join $::env(REPORTS_DIR) 6_signoff.rpt]
set report [open $report_file w]

# slack by corner
foreach corner $::env(CORNERS) {
  foreach {check side} {setup max hold min} {
    set slack [format %.3f [worst_slack -$side -corner $corner]]
    puts $report "corner $corner $check worst_slack $slack"
  }
}

# signal nets left without wires
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report "signal_nets $signal_nets"
puts $report "unrouted_nets $unrouted"

# size
puts $report "instances [llength [get_cells *]]"
set core_area [[[ord::get_db_block] getCoreArea] area]
puts $report "core_area_um2 [format %.1f [expr {[ord::dbu_to_microns 1] ** 2 * $core_area}]]"
close $report
