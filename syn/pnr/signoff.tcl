# Figures for the pass check, written after the final report

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

proc worst_slack {delay corner args} {
  with_output_to_variable text {
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 -format end -digits 4 \
      {*}$args
  }
  set worst ""
  foreach {match slack} [regexp -all -inline {(-?[0-9.]+) \((?:MET|VIOLATED)\)} $text] {
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  if {$worst eq ""} {
    return none
  }
  return $worst
}

# clocks
foreach clock [all_clocks] {
  puts $report [format "clock %s period %.4f" [get_name $clock] [get_property $clock period]]
}

# slack per corner
foreach corner $::env(CORNERS) {
  puts $report "corner $corner setup [worst_slack max $corner] hold [worst_slack min $corner]"
}

# paths between the clocks
set crossing_report [open $::env(REPORTS_DIR)/6_crossing.rpt w]
foreach corner $::env(CORNERS) {
  foreach launch [all_clocks] {
    foreach capture [all_clocks] {
      if {$launch eq $capture} {
        continue
      }
      set pair [list -from $launch -to $capture]
      puts $report [format "crossing %s %s %s setup %s hold %s" $corner [get_name $launch] \
        [get_name $capture] [worst_slack max $corner {*}$pair] [worst_slack min $corner {*}$pair]]
      with_output_to_variable paths {
        report_checks -path_delay min_max -scenes $corner -group_path_count 5 -digits 4 {*}$pair
      }
      puts $crossing_report "Corner $corner, [get_name $launch] to [get_name $capture]\n$paths"
    }
  }
}
close $crossing_report

# first to second flop of every two-flop synchronizer
set sync_pair [list -from [get_cells -hierarchical *.meta_q*] -to [get_cells -hierarchical *.sync_q*]]
set sync_report [open $::env(REPORTS_DIR)/6_synchronizer.rpt w]
foreach corner $::env(CORNERS) {
  puts $report [format "synchronizer %s setup %s hold %s" $corner \
    [worst_slack max $corner {*}$sync_pair] [worst_slack min $corner {*}$sync_pair]]
  with_output_to_variable paths {
    report_checks -path_delay min_max -scenes $corner -group_path_count 100 -format end -digits 4 \
      {*}$sync_pair
    report_checks -path_delay min_max -scenes $corner -digits 4 {*}$sync_pair
  }
  puts $sync_report "Corner $corner\n$paths"
}
close $sync_report

# Every port needs both a min and a max delay, and every endpoint a check.
with_output_to_variable gaps {
  check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock -loops
}
set gap_count 0
foreach line [split $gaps "\n"] {
  if {[string trim $line] ne ""} {
    puts $report "constraint gap: $line"
    incr gap_count
  }
}
puts $report "constraint gaps $gap_count"

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted nets $unrouted"

close $report
