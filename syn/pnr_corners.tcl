# Layout figures per corner, run by the flow at the end of its final report
# with the extracted parasitics loaded. syn/pnr_report.py reads the file.
set out [open $::env(REPORTS_DIR)/6_corners.rpt w]

# WORST SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set ends [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 1 -endpoint_path_count 1]
    if {[llength $ends] == 0} {
      puts $out "slack $corner $check none"
      continue
    }
    set worst {}
    foreach end $ends {
      set slack [get_property $end slack]
      if {$worst eq {} || $slack < $worst} { set worst $slack }
    }
    puts $out [format "slack %s %s %.1f" $corner $check $worst]
  }
}

# CROSSINGS PER CORNER
# Worst slack of the paths from each clock to each other one. A unit with two
# clocks has paths both ways, so a pair without one means a crossing has
# fallen out of timing.
set clocks {}
foreach clock [all_clocks] { lappend clocks [get_name $clock] }
set clocks [lsort $clocks]
puts $out "clocks $clocks"
foreach from $clocks {
  foreach to $clocks {
    if {$from eq $to} continue
    foreach corner $::env(CORNERS) {
      foreach {check delay} {setup max hold min} {
        set paths [find_timing_paths -from [get_clocks $from] -to [get_clocks $to] \
          -path_delay $delay -corner $corner -group_path_count 1 -endpoint_path_count 1]
        set worst {}
        foreach path $paths {
          set slack [get_property $path slack]
          if {$worst eq {} || $slack < $worst} { set worst $slack }
        }
        if {$worst eq {}} {
          puts $out "crossing $from $to $corner $check none"
        } else {
          puts $out [format "crossing %s %s %s %s %.1f" $from $to $corner $check $worst]
        }
      }
    }
  }
}

# CELLS AND UNROUTED NETS
# A signal net with two or more pins and no wire is unrouted.
set block [ord::get_db_block]
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if {$type eq "BLOCK"} { incr macros }
  if {[string match CORE* $type] && $type ni {CORE_SPACER CORE_WELLTAP}} { incr cells }
}
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] ni {SIGNAL CLOCK RESET}} continue
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} { incr unrouted }
}
puts $out "cells $cells"
puts $out "macros $macros"
puts $out "unrouted $unrouted"
close $out
