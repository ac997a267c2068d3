# WORD-LEVEL NETLIST
# The coarse steps of synth without alumacc, so that every operator stays a
# cell that write_verilog prints as an expression. Flops, muxes, memories and
# constant tables are mapped. Only the bitwise muxes, which write_verilog
# cannot print, are mapped to gates.
hierarchy -check -top fuj_dpd_top
proc
flatten
opt_expr
opt_clean
check
opt -nodffe -nosdff
fsm
opt
wreduce
peepopt
opt_clean
share
opt
memory -nomap
opt_clean
opt -fast -full
memory_map
opt -full
techmap t:$bwmux
opt_clean -purge

# CHECKS
# An initial value would hide the unknown start, and a latch or an
# asynchronous load has no place in this design.
check -assert
select -assert-none a:init
select -assert-none t:$dlatch t:$adlatch t:$aldff t:$aldffe t:$dffsr t:$dffsre t:$sr t:$mem_v2 t:$mem
select -assert-none t:$alu t:$macc t:$macc_v2 t:$bwmux t:$fa t:$lcu
select -assert-count 6 t:fakeram7_2048x39

rename fuj_dpd_top fuj_dpd_top_gates
