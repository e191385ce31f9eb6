# Timing constraints of ddr_frame_addr_seq: one 10 ns clock (100 MHz); every input and
# output delayed by at most 20 % of the period and at least 0 against it, driven
# by and loading the platform's port buffer.
current_design ddr_frame_addr_seq

set clk_name      clk
set clk_period_ns 10.0
set io_fraction   0.2

create_clock -name $clk_name -period $clk_period_ns [get_ports clk]

# The configuration inputs are quasi-static and taken only on cfg_apply, but
# they keep the same input delay as every other port: no timing exception.
set_input_delay  -max [expr {$clk_period_ns * $io_fraction}] -clock $clk_name [all_inputs -no_clocks]
set_output_delay -max [expr {$clk_period_ns * $io_fraction}] -clock $clk_name [all_outputs]

# Minimum delays, for the hold checks at the ports: no minimum clock-to-output
# is assumed of the logic driving an input, so it may change right at the edge,
# and an output's consumer is taken to need it held for 0 ns after the edge.
# An integrator whose consumer needs more sets minus that figure here.
set_input_delay  -min 0.0 -clock $clk_name [all_inputs -no_clocks]
set_output_delay -min 0.0 -clock $clk_name [all_outputs]

# Every input is driven by, and every output loads, the platform's own buffer
# (the cell the flow's synthesis also takes as a port's driver), so input slews
# and output loads are real ones.
set port_buffer sg13g2_buf_4
set_driving_cell -lib_cell $port_buffer -pin X [all_inputs -no_clocks]
set_load [get_property [lindex [get_lib_pins */$port_buffer/A] 0] capacitance] [all_outputs]
