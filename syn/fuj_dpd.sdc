current_design fuj_dpd_top

# CLOCKS (ps)
set dp_period 2170
set obs_period 4340
create_clock -name clk_dp -period $dp_period [get_ports clk_dp]
create_clock -name clk_obs -period $obs_period [get_ports clk_obs]

# Both clocks come from one synthesizer with their rising edges aligned, so
# they are created in phase and every path between them is timed at its edge
# relation: one clk_dp period for setup and the common edge for hold. The
# fixed pop latency of the observation FIFO and the edge marker of the
# scheduler depend on exactly that relation.

# PORT DELAYS
set io_max 0.2
set io_min 0.05

set dp_inputs [get_ports {s_axis_tvalid* s_axis_tdata* m_axis_tready* psel penable pwrite paddr* pwdata* pstrb* pprot*}]
set dp_outputs [get_ports {s_axis_tready* m_axis_tvalid* m_axis_tdata* orx_retune orx_chain* orx_tune* orx_settle* prdata* pready pslverr irq*}]
set obs_inputs [get_ports {s_axis_orx_tvalid s_axis_orx_tdata* s_axis_orx_tuser*}]
set obs_outputs [get_ports {s_axis_orx_tready}]

set_input_delay -max [expr {$dp_period * $io_max}] -clock clk_dp $dp_inputs
set_input_delay -min [expr {$dp_period * $io_min}] -clock clk_dp $dp_inputs
set_output_delay -max [expr {$dp_period * $io_max}] -clock clk_dp $dp_outputs
set_output_delay -min [expr {$dp_period * $io_min}] -clock clk_dp $dp_outputs
set_input_delay -max [expr {$obs_period * $io_max}] -clock clk_obs $obs_inputs
set_input_delay -min [expr {$obs_period * $io_min}] -clock clk_obs $obs_inputs
set_output_delay -max [expr {$obs_period * $io_max}] -clock clk_obs $obs_outputs
set_output_delay -min [expr {$obs_period * $io_min}] -clock clk_obs $obs_outputs

# RESETS
# The reset nets are not buffered before placement, so only data pins are
# timed there: the reset inputs and every asynchronous clear are false paths.
set_false_path -from [get_ports {rst_dp_n rst_obs_n}]
set_false_path -to [all_registers -async_pins]
