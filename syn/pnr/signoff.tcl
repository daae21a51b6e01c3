# Sign-off figures of the routed unit, one per line, read by report.py

set signoff [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Slack by corner, with the ends of the worst path
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set worst ""
    foreach path [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1] {
      if { $worst eq "" || [get_property $path slack] < [get_property $worst slack] } {
        set worst $path
      }
    }
    if { $worst eq "" } {
      puts $signoff "$check $corner none"
    } else {
      puts $signoff [format "%s %s %.1f %s %s" $check $corner [get_property $worst slack] \
        [get_full_name [get_property $worst startpoint]] [get_full_name [get_property $worst endpoint]]]
    }
  }
}

# Nets without wires
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $signoff "unrouted $unrouted"

# Cells, area and macros
set cells 0
set macros 0
set area 0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [$master getType] in {CORE_WELLTAP ENDCAP} } {
    continue
  }
  incr cells
  if { [$master isBlock] } {
    incr macros
  }
  set area [expr { $area + [$master getWidth] * [$master getHeight] }]
}
set dbu [[ord::get_db_block] getDbUnitsPerMicron]
puts $signoff "cells $cells"
puts $signoff [format "area %.1f" [expr { $area / $dbu / $dbu }]]
puts $signoff "macros $macros"
close $signoff
