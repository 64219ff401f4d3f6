# worst slack at each corner, unrouted nets and the worst paths, for the report script
set channel [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach corner $::env(CORNERS) {
  puts $channel [format "corner %s setup %.3f hold %.3f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
  report_checks -corner $corner -path_delay min_max -fields {slew capacitance fanout} \
    > $::env(REPORTS_DIR)/6_paths_$corner.rpt
}

# a signal net of two or more pins without a wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $channel "unrouted nets $unrouted"
close $channel
