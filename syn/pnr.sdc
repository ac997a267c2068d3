# CLOCKS (ps)
# Both clocks come from one synthesizer with their rising edges aligned, so
# they are created in phase and every path between them is timed at its edge
# relation. A crossing then has one clk_dp period for setup, and hold is
# checked on the common edge. The fixed pop latency of the observation FIFO
# and the edge marker of the scheduler depend on exactly that relation.
set periods {clk_dp 2170 clk_obs 4340}
set clock_ports {}
foreach pair $::env(PNR_CLOCKS) {
  lassign [split $pair :] name port
  create_clock -name $name -period [dict get $periods $name] [get_ports $port]
  lappend clock_ports $port
}

# PORT DELAYS
# A unit port is driven or sampled by a register of a neighbouring unit. The
# maximum delay leaves that unit a fifth of the period and the minimum
# delay is about its clock-to-output time. The resets get the same delays,
# so recovery and removal are checked once their nets are buffered.
set io_max 0.2
set io_min 0.05
set obs_names {}
foreach pattern $::env(PNR_OBS_PORTS) {
  foreach port [get_ports $pattern] { lappend obs_names [get_full_name $port] }
}
proc port_clock {port} {
  global obs_names
  if {[lsearch -exact $obs_names [get_full_name $port]] >= 0} { return clk_obs }
  return [lindex [split [lindex $::env(PNR_CLOCKS) 0] :] 0]
}
foreach port [all_inputs] {
  if {[lsearch -exact $clock_ports [get_full_name $port]] >= 0} continue
  set clock [port_clock $port]
  set period [dict get $periods $clock]
  set_input_delay -max [expr {$period * $io_max}] -clock $clock $port
  set_input_delay -min [expr {$period * $io_min}] -clock $clock $port
}
foreach port [all_outputs] {
  set clock [port_clock $port]
  set period [dict get $periods $clock]
  set_output_delay -max [expr {$period * $io_max}] -clock $clock $port
  set_output_delay -min [expr {$period * $io_min}] -clock $clock $port
}
