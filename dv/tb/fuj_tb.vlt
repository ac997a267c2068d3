`verilator_config

// The bench compares 64-bit cycle counts with 32-bit settings and constants, and every such widening is intended
lint_off -rule WIDTHEXPAND -file "*dv/tb/fuj_tb_top.sv"
