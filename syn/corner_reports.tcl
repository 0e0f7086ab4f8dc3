# CORNER REPORTS
# The flow's own slack figures merge both corners, so setup and hold are
# reported again at each corner alone.
set corner_report $::env(REPORTS_DIR)/6_corners.rpt
set corner_paths $::env(REPORTS_DIR)/6_setup_paths.rpt
set corner_endpoints 100000

proc corner_section {report title delay corner count slack_limit} {
  set channel [open $report a]
  puts $channel $title
  close $channel
  if {$slack_limit eq ""} {
    report_checks -path_delay $delay -corner $corner -group_path_count $count -format end -digits 4 >> $report
  } else {
    report_checks -path_delay $delay -corner $corner -slack_max $slack_limit -group_path_count $count \
      -endpoint_path_count 1 -format end -digits 4 >> $report
  }
}

close [open $corner_report w]
foreach {check delay} {setup max hold min} {
  foreach corner {slow fast} {
    corner_section $corner_report "$check worst $corner" $delay $corner 1 ""
    corner_section $corner_report "$check failing $corner" $delay $corner $corner_endpoints 0
  }
}

# ROUTED NETS
# Every signal net with two or more pins must have routed wires.
set block [ord::get_db_block]
set signal_nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}

set channel [open $corner_report a]
puts $channel "routed nets"
puts $channel "signal nets $signal_nets"
puts $channel "unrouted nets [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $channel "unrouted $name"
}
puts $channel "end"
close $channel

# WORST SETUP PATHS
report_checks -path_delay max -corner slow -group_path_count 20 -endpoint_path_count 1 \
  -sort_by_slack -fields {fanout} -digits 4 > $corner_paths
