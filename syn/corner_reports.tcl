# CORNER REPORTS
# The flow's own slack figures merge both corners, so setup is reported again
# at the slow corner alone and hold at the fast corner alone.
set corner_report $::env(REPORTS_DIR)/6_corners.rpt
set corner_paths $::env(REPORTS_DIR)/6_setup_paths.rpt
set corner_endpoints 100000

set channel [open $corner_report w]
puts $channel "setup worst slow"
close $channel
report_checks -path_delay max -corner slow -group_path_count 1 -format end -digits 4 >> $corner_report

set channel [open $corner_report a]
puts $channel "setup failing slow"
close $channel
report_checks -path_delay max -corner slow -slack_max 0 -group_path_count $corner_endpoints \
  -endpoint_path_count 1 -format end -digits 4 >> $corner_report

set channel [open $corner_report a]
puts $channel "hold worst fast"
close $channel
report_checks -path_delay min -corner fast -group_path_count 1 -format end -digits 4 >> $corner_report

set channel [open $corner_report a]
puts $channel "hold failing fast"
close $channel
report_checks -path_delay min -corner fast -slack_max 0 -group_path_count $corner_endpoints \
  -endpoint_path_count 1 -format end -digits 4 >> $corner_report

set channel [open $corner_report a]
puts $channel "end"
close $channel

# WORST SETUP PATHS
report_checks -path_delay max -corner slow -group_path_count 20 -endpoint_path_count 1 \
  -sort_by_slack -fields {fanout} -digits 4 > $corner_paths
