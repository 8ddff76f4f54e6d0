# Sign-off figures of the routed design

set signoff [open [file join $::env(REPORTS_DIR) 6_signoff.rpt] w]

# Worst setup and hold slack at each corner
foreach corner $::env(CORNERS) {
  set line "corner $corner"
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -scenes $corner -sort_by_slack -group_path_count 1]
    if {[llength $ends] == 0} {
      set line "$line $check none"
    } else {
      set line "$line $check [format %.1f [get_property [lindex $ends 0] slack]]"
    }
  }
  puts $signoff $line
}

# Combinational paths through the block at the slow corner
# AVC_SIGNOFF_PATHS holds pairs of port names, each taken as a prefix.
foreach {from to} $::env(AVC_SIGNOFF_PATHS) {
  set ends [find_timing_paths -path_delay max -scenes WC -from [get_ports $from*] \
    -to [get_ports $to*] -group_path_count 1]
  if {[llength $ends] == 0} {
    puts $signoff "path $from $to none"
  } else {
    set end [lindex $ends 0]
    puts $signoff "path $from $to arrival [format %.1f [get_property $end arrival]]\
 required [format %.1f [get_property $end required]] slack [format %.1f [get_property $end slack]]"
  }
}

# Count cells, area and unrouted nets
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![string match CORE* [$master getType]] || [$master getType] in {CORE_SPACER CORE_WELLTAP}} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($microns * $microns)}]
}
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $signoff "cells $cells area [format %.1f $area]"
puts $signoff "nets $nets unrouted $unrouted"
close $signoff
