proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    puts stderr "synth: $name is not set"
    exit 2
  }
  return [string trim $::env($name)]
}

proc fail {text} {
  puts stderr "synth: FAILED: $text"
  exit 1
}

# file lists: one path a line, nested with -f, paths from the repository root
proc list_files {path} {
  if {![file readable $path]} {
    fail "cannot read file list $path"
  }
  set channel [open $path r]
  set words [regsub -all {//[^\n]*|#[^\n]*} [read $channel] ""]
  close $channel
  set files {}
  set nested 0
  foreach word $words {
    if {$nested} {
      lappend files {*}[list_files $word]
      set nested 0
    } elseif {$word eq "-f"} {
      set nested 1
    } elseif {[string index $word 0] in {- +}} {
      fail "unexpected option $word in $path"
    } else {
      lappend files $word
    }
  }
  return $files
}

proc read_text {path} {
  if {![file readable $path]} {
    fail "report $path was not written"
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# a report must hold every section asked for
proc require {path sections} {
  set text [read_text $path]
  foreach {pattern name} $sections {
    if {![regexp -line -- $pattern $text]} {
      fail "$path has no $name"
    }
  }
}

set top [setting SYNTH_TOP]
set file_list [setting SYNTH_FILES]
set sdc [setting SYNTH_SDC]
set out [setting SYNTH_DIR]
set cell_libs [setting SYNTH_LIBS]
set macro_libs [setting SYNTH_MACRO_LIBS]
set dont_use [setting SYNTH_DONT_USE]
set resets [setting SYNTH_RESETS]
set threads [setting SYNTH_THREADS]
set path_count [setting SYNTH_PATHS]

file mkdir $out
set report(netlist) [file join $out $top.v]
foreach name {timing area estimate units} {
  set report($name) [file join $out $top.$name.rpt]
}
foreach name [array names report] {
  file delete -force $report($name)
}

# libraries: standard cells first, since the first one sets the units, macros last
foreach lib [concat $cell_libs $macro_libs] {
  if {![file readable $lib]} {
    fail "missing library $lib"
  }
  read_liberty $lib
}
set_dont_use $dont_use

# registers keep their polarity so that the netlist can be proved against the RTL
set_design_rules -same_polarity
set_reset_inputs $resets
set_thread_count $threads

set sources [list_files $file_list]
if {[llength $sources] == 0} {
  fail "$file_list lists no sources"
}
read_rtl -top $top $sources
read_sdc $sdc

# inner stages guide the equivalence checker and leave the netlist as it is
set synth_args {}
if {[info exists ::env(SYNTH_STAGES)] && [string trim $::env(SYNTH_STAGES)] ne ""} {
  file delete -force $::env(SYNTH_STAGES)
  lappend synth_args -stages $::env(SYNTH_STAGES)
}

set start [clock seconds]
synthesize {*}$synth_args
set runtime [expr {[clock seconds] - $start}]

write_netlist $report(netlist)

# timing at the period of the constraints
report_results > $report(timing)
report_wns -as_given >> $report(timing)
report_tns -as_given >> $report(timing)
report_checks -path_count $path_count -as_given >> $report(timing)
report_checks -path_count [expr {$path_count * 10}] -format end -as_given >> $report(timing)
report_estimate -path_count 4 > $report(estimate)

# area and cells
report_cell_usage > $report(area)
report_design_area >> $report(area)

# worst endpoint of each top-level instance and of the outputs
array set worst {}
array set flops {}
foreach pin [all_registers -data_pins] {
  set name [get_full_name $pin]
  set unit [lindex [split $name .] 0]
  if {$unit eq $name} {
    set unit $top
  }
  set slack [get_property $pin slack_max]
  incr flops($unit)
  if {![info exists worst($unit)] || $slack < [lindex $worst($unit) 0]} {
    set worst($unit) [list $slack $name]
  }
}
foreach port [all_outputs] {
  set slack [get_property $port slack_max]
  incr flops(outputs) 0
  if {![info exists worst(outputs)] || $slack < [lindex $worst(outputs) 0]} {
    set worst(outputs) [list $slack [get_full_name $port]]
  }
}
set channel [open $report(units) w]
puts $channel [format "%-24s %10s %12s  %s" unit registers "slack (ps)" endpoint]
foreach unit [lsort [array names worst]] {
  lassign $worst($unit) slack endpoint
  set count [expr {$unit eq "outputs" ? "-" : $flops($unit)}]
  puts $channel [format "%-24s %10s %12.1f  %s" $unit $count $slack $endpoint]
}
puts $channel "synthesis runtime $runtime s"
close $channel
foreach unit [lsort [array names worst]] {
  set end [lindex $worst($unit) 1]
  if {$unit eq "outputs"} {
    report_checks -to [get_ports $end] -as_given >> $report(units)
  } else {
    report_checks -to [get_pins $end] -as_given >> $report(units)
  }
}

# every section present, then the timing verdict
require $report(timing) {
  {^cells [0-9]+} {cell count}
  {^registers [0-9]+} {register count}
  {^area [0-9.]+} {area}
  {^wns -?[0-9.]+} {worst negative slack}
  {^tns -?[0-9.]+} {total negative slack}
  {^Endpoint .*, slack -?[0-9.]+} {worst paths}
}
require $report(area) {
  {^=== } {cell usage}
  {Chip area for module} {design area}
}
require $report(units) {
  {^Endpoint .*, slack -?[0-9.]+} {paths by unit}
}
require $report(estimate) {
  {^Module \S+: period [0-9.]+} {period of the estimate}
  {^Path from .*slack -?[0-9.]+} {estimated paths}
}
if {![file exists $report(netlist)] || [file size $report(netlist)] == 0} {
  fail "no netlist written"
}

set wns [worst_slack -as_given]
set tns [total_negative_slack -as_given]
if {$wns >= 1e29} {
  fail "no path is timed"
}
set estimate [read_text $report(estimate)]
set period 1e30
foreach clock [all_clocks] {
  set period [expr {min($period, [get_property $clock period])}]
}
regexp -line {^Module \S+: period ([0-9.]+)} $estimate -> aim
if {abs($aim - $period) > 0.5} {
  fail "synthesis aimed at a period of $aim ps, not the $period ps of the constraints"
}

# setup slack by the timing of the netlist and by the estimate of the layout
set misses {}
if {$wns < 0} {
  lappend misses [format "worst setup slack %.1f ps, total %.1f ps, in %s" $wns $tns $report(timing)]
}
foreach {match slack} [regexp -all -inline -line {^Path from .*slack (-?[0-9.]+)} $estimate] {
  if {$slack < 0} {
    lappend misses "layout estimate: $match"
  }
}
puts [format "synth: worst slack %.1f ps, total negative slack %.1f ps, %d s; reports in %s" \
    $wns $tns $runtime $out]
if {[llength $misses] > 0} {
  fail "the clock of $period ps is missed\n  [join $misses "\n  "]"
}
puts "synth: met"
