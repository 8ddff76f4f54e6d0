# Slow-corner synthesis

lassign $argv out_dir top reset_port clock_gate_cell sdc threads libraries dont_use \
    through_name through_from through_to
set sources [lrange $argv 11 end]

proc progress {text} {
  puts "synth: $text"
  flush stdout
}

proc fail {text} {
  puts "synth: FAIL: $text"
  exit 1
}

# Read libraries and sources
progress "reading [llength $libraries] libraries and [llength $sources] sources"
set_thread_count $threads
read_liberty $libraries
set_dont_use $dont_use
set_design_rules -same_polarity
set_reset_inputs $reset_port

# Leave the clock tree out of the estimate
# The reports take clocks as ideal. With the estimated tree, inputs gained its
# latency, and synthesis left input paths that missed in the reports.
set_layout_estimate -figures {latency 0}
read_rtl -top $top {*}$sources
read_sdc $sdc

# Build the netlist
progress "synthesizing $top"
set start [clock seconds]
file delete -force $out_dir/stages
synthesize -stages $out_dir/stages
set seconds [expr {[clock seconds] - $start}]
write_netlist $out_dir/$top.v
progress "netlist written after $seconds s"

# Write the tool reports
# Slacks are taken at the period of the constraints, with ideal clocks.
progress "writing reports"
report_results > $out_dir/synth_results.txt
report_design_area > $out_dir/synth_area.txt
report_cell_usage -flat >> $out_dir/synth_area.txt
report_checks -path_count 5 -as_given > $out_dir/synth_paths.txt
set groups [list \
    "input to register" [all_inputs] [all_registers -data_pins] \
    "register to register" [all_registers -cells] [all_registers -data_pins] \
    "register to output" [all_registers -cells] [all_outputs] \
    "input to output" [all_inputs] [all_outputs]]
close [open $out_dir/synth_groups.txt w]
foreach {group from to} $groups {
  set file [open $out_dir/synth_groups.txt a]
  puts $file "== $group"
  close $file
  report_checks -from $from -to $to -path_count 5 -format end -as_given >> $out_dir/synth_groups.txt
}

# Report the combinational path through the block
# A block that names none must have no path from an input other than its
# reset to an output. The reset can still reach the valid outputs through one
# gate, and the output delays cover that.
if {$through_name ne ""} {
  set through_report synth_$through_name
  report_checks -from [get_ports $through_from] -to [get_ports $through_to] -as_given \
      > $out_dir/$through_report.txt
} else {
  set through_report synth_through
  set data_inputs [list]
  foreach port [all_inputs -no_clocks] {
    if {[get_full_name $port] ne $reset_port} {
      lappend data_inputs $port
    }
  }
  report_checks -from $data_inputs -to [all_outputs] -path_count 5 -as_given \
      > $out_dir/$through_report.txt
}
report_estimate -path_count 4 > $out_dir/synth_estimate.txt
report_check_types > $out_dir/synth_limits.txt

# Count registers by their clock
# Each gated register is counted against the gate cell that drives its clock
# pin, and each ungated one against the scope that holds it.
set registers 0
set gated 0
set gates [dict create]
set ungated_by_scope [dict create]
foreach pin [all_registers -clock_pins] {
  incr registers
  set driver ""
  foreach other [get_pins -of_objects [get_nets -of_objects $pin]] {
    if {[get_property $other direction] eq "output"} {
      set driver [get_cells -of_objects $other]
    }
  }
  if {$driver ne "" && [get_property $driver ref_name] eq $clock_gate_cell} {
    incr gated
    dict incr gates [get_full_name $driver]
  } else {
    set name [get_full_name [get_cells -of_objects $pin]]
    set dot [string last . [lindex [split $name {$}] 0]]
    set scope [expr {$dot < 0 ? $top : [string range $name 0 [expr {$dot - 1}]]}]
    dict incr ungated_by_scope $scope
  }
}
set flops [open $out_dir/synth_flops.txt w]
puts $flops "registers $registers"
puts $flops "behind $clock_gate_cell [dict size $gates] gates: $gated"
puts $flops "on the ungated clock: [expr {$registers - $gated}]"
foreach gate [lsort -dictionary [dict keys $gates]] {
  puts $flops "gate $gate [dict get $gates $gate]"
}
foreach scope [lsort -dictionary [dict keys $ungated_by_scope]] {
  puts $flops "ungated $scope [dict get $ungated_by_scope $scope]"
}
close $flops

# Write the summary
set slack [worst_slack -max -as_given]
set area_file [open $out_dir/synth_area.txt]
set found [regexp {area ([0-9.]+)} [read $area_file] -> area]
close $area_file
if {!$found} {
  fail "no total area in the area report"
}
set summary [open $out_dir/synth_summary.txt w]
puts $summary "area [format %.1f $area] um2"
puts $summary "registers $registers, $gated behind clock gates, [expr {$registers - $gated}] on the ungated clock"
puts $summary "worst setup slack [format %.1f $slack] ps"
puts $summary "total negative slack [format %.1f [total_negative_slack -max -as_given]] ps"
puts $summary "synthesis time $seconds s"
close $summary
set summary [open $out_dir/synth_summary.txt]
puts -nonewline [read $summary]
close $summary

# Check the reports
foreach file [list synth_results synth_area synth_paths synth_groups $through_report synth_estimate \
    synth_limits synth_flops synth_summary] {
  set file $out_dir/$file.txt
  if {![file exists $file] || [file size $file] == 0} {
    fail "report [file tail $file] is missing or empty"
  }
}
set paths [open $out_dir/synth_paths.txt]
set text [read $paths]
close $paths
if {![regexp {slack \((met|violated)\)} $text]} {
  fail "no timed path in the path report"
}
set file [open $out_dir/synth_groups.txt]
set text [read $file]
close $file
foreach {group from to} $groups {
  if {$group eq "input to output" && $through_name eq ""} {
    continue
  }
  if {![regexp "== $group\nEndpoint \[^\n\]*, slack -?\[0-9.\]+" $text]} {
    fail "no $group path in the group report"
  }
}
if {$through_name eq ""} {
  set file [open $out_dir/$through_report.txt]
  set text [read $file]
  close $file
  if {[string trim $text] ne "no path is found"} {
    fail "a path runs from an input other than $reset_port to an output, see $through_report.txt"
  }
}
if {$slack >= 1e29} {
  fail "no path is timed"
}
if {$slack < 0} {
  fail "worst setup slack is [format %.1f $slack] ps"
}
progress "timing met, worst setup slack [format %.1f $slack] ps"
