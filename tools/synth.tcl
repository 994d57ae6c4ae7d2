# Synthesis of the full design at the slow corner

array set opt {-threads 1 -resets {} -lefs {} -params {} -stages {}}
array set opt $argv
foreach key {-top -list -sdc -out -libs} {
  if {![info exists opt($key)]} {
    puts stderr "synth.tcl: $key is missing"
    exit 2
  }
}

# libraries
set_thread_count $opt(-threads)
foreach lib [split $opt(-libs) ,] {
  read_liberty $lib
}
foreach lef [split $opt(-lefs) ,] {
  read_lef $lef
}

# sources, from the file list
# Only +incdir+, -F of another list and plain file names are taken, each relative to its list.
proc read_list {list} {
  set base [file dirname $list]
  set sources {}
  set handle [open $list]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^\+incdir\+(.+)$} $line -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        read_rtl -include [file join $base $dir]
      }
    } elseif {[regexp {^-F\s+(\S+)$} $line -> nested]} {
      lappend sources {*}[read_list [file join $base $nested]]
    } elseif {[string match {[-+]*} $line]} {
      puts stderr "synth.tcl: cannot take this line of $list: $line"
      exit 2
    } else {
      lappend sources [file join $base $line]
    }
  }
  close $handle
  return $sources
}
set sources [read_list $opt(-list)]

set params {}
foreach param [split $opt(-params) ,] {
  lappend params -parameter $param
}
read_rtl -top $opt(-top) {*}$params {*}$sources

# constraints and rules
if {$opt(-resets) ne ""} {
  set_reset_inputs [split $opt(-resets) ,]
}
set_design_rules -same_polarity
read_sdc $opt(-sdc)

if {$opt(-stages) ne ""} {
  synthesize -stages $opt(-stages)
} else {
  synthesize
}

# reports
report_results > $opt(-out)/results.rpt
report_cell_usage > $opt(-out)/area.rpt
report_checks -path_count 20 > $opt(-out)/timing.rpt
report_estimate -path_count 4 > $opt(-out)/estimate.rpt
write_netlist $opt(-out)/$opt(-top).v

proc read_file {path} {
  set handle [open $path]
  set text [read $handle]
  close $handle
  return $text
}

# Paths between clocks, one report per pair of clocks
set crossings {}
foreach launch [all_clocks] {
  foreach capture [all_clocks] {
    set from [get_name $launch]
    set to [get_name $capture]
    if {$from eq $to} {
      continue
    }
    set report $opt(-out)/timing_${from}_to_${to}.rpt
    report_checks -from $launch -to $capture -path_count 20 > $report
    set worst none
    foreach {match slack} [regexp -all -inline {slack (-?[0-9.]+)} [read_file $report]] {
      if {$worst eq "none" || $slack < $worst} {
        set worst $slack
      }
    }
    lappend crossings "$from to $to" $worst
  }
}

# The estimate's paths, worst first
# Every path line must be read, so a report whose form has changed fails instead of passing.
set estimate_file $opt(-out)/estimate.rpt
if {![file exists $estimate_file]} {
  puts stderr "synth.tcl: no estimate.rpt"
  exit 1
}
set estimates {}
foreach line [split [read_file $estimate_file] "\n"] {
  if {![string match "Path from *" $line]} {
    continue
  }
  if {![regexp {^Path from (\S+) to (\S+): .*, slack (-?[0-9]+\.[0-9]+)$} $line -> from to path_slack]} {
    puts stderr "synth.tcl: cannot read this line of estimate.rpt: $line"
    exit 1
  }
  lappend estimates [list $path_slack $from $to]
}
if {[llength $estimates] == 0} {
  puts stderr "synth.tcl: no path in estimate.rpt"
  exit 1
}
set estimates [lsort -real -index 0 $estimates]
set estimate_slack [lindex $estimates 0 0]

set slack [sta::worst_slack -max]
set summary [open $opt(-out)/results.rpt a]
puts $summary [format "static worst slack %.4f" $slack]
puts $summary [format "estimate worst slack %.3f" $estimate_slack]
foreach path [lrange $estimates 0 2] {
  lassign $path path_slack from to
  puts $summary [format "estimate path %s -> %s slack %.3f" $from $to $path_slack]
}
foreach {pair worst} $crossings {
  puts $summary "crossing $pair worst slack $worst"
}
close $summary

# Both the static timing and the estimate of the layout must meet the clock.
set missed 0
if {$slack < 0} {
  puts stderr "synth.tcl: the clock is missed, worst slack $slack"
  set missed 1
}
if {$estimate_slack < 0} {
  puts stderr "synth.tcl: the estimate of the layout misses the clock, worst slack $estimate_slack"
  set missed 1
}
if {$missed} {
  exit 1
}
