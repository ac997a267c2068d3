# Unit timing at the datapath clock (ps). Every unit input comes from a
# register of a neighbouring unit or of the register file, so an input is
# given the clock-to-output delay of a reset flop at WC (about 110 ps) and
# an output the setup of one.
set period 2170
create_clock -name clk -period $period [get_ports clk]

set data_in [delete_from_list [all_inputs] [get_ports {clk rst_n adv}]]
set_input_delay 110 -clock clk $data_in
set_output_delay 30 -clock clk [all_outputs]

# The advance enable is a flop output that placement buffers as a tree, so
# it is timed from an ideal driver here. The resets are unbuffered before
# placement and are not timed.
set_input_delay 110 -clock clk [get_ports adv]
set_false_path -from [get_ports rst_n]
