# Timing constraints of ddr_refresh_auditor: one 10 ns clock (100 MHz), every
# input and output delayed by 20 % of the period against it.
current_design ddr_refresh_auditor

set clk_name      clk
set clk_period_ns 10.0
set io_fraction   0.2

create_clock -name $clk_name -period $clk_period_ns [get_ports clk]

# The settings are quasi-static but keep the same input delay as every other
# port: no timing exception.
set_input_delay  [expr {$clk_period_ns * $io_fraction}] -clock $clk_name [all_inputs -no_clocks]
set_output_delay [expr {$clk_period_ns * $io_fraction}] -clock $clk_name [all_outputs]
