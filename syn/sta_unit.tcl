set plat $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach f [glob $plat/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] {
  if {[string match "*FAKE*" $f]} continue
  read_liberty $f
}
read_verilog $::env(RES)/1_2_yosys.v
link_design $::env(UNIT)
read_sdc [file dirname [info script]]/unit.sdc
report_checks -path_delay max -group_path_count 1 -fields {fanout slew cap} -digits 1 -format full_clock_expanded
puts "---- reg2reg"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] -digits 1
puts "---- in2reg"
report_checks -path_delay max -from [all_inputs] -to [all_registers -data_pins] -digits 1
puts "---- reg2out"
report_checks -path_delay max -to [all_outputs] -digits 1
puts "---- endpoints"
report_check_types -max_delay -violators -digits 1 > /dev/null
set n 0
foreach p [find_timing_paths -path_delay max -group_path_count 100000 -endpoint_path_count 1 -slack_max 0] { incr n }
puts "failing endpoints: $n"
report_wns -digits 1
report_tns -digits 1
puts "---- worst slack per register group"
array set worst {}
foreach p [find_timing_paths -path_delay max -group_path_count 200000 -endpoint_path_count 1 -unique_paths_to_endpoint] {
  set pin [get_full_name [get_property $p endpoint]]
  regsub {\[[0-9]+\]\$_.*$} $pin {} grp
  regsub {\$_.*$} $grp {} grp
  regsub {\[[0-9]+\]$} $grp {} grp
  set s [get_property $p slack]
  if {![info exists worst($grp)] || $s < $worst($grp)} { set worst($grp) $s }
}
foreach g [lsort [array names worst]] { puts [format "%-45s %8.1f" $g $worst($g)] }
