# Slack at each corner

# Report the worst setup and hold endpoint of every corner
foreach corner $::env(CORNERS) {
  puts "Corner $corner, setup"
  report_checks -path_delay max -corner $corner -group_path_count 1 -format end
  puts "Corner $corner, hold"
  report_checks -path_delay min -corner $corner -group_path_count 1 -format end
}
