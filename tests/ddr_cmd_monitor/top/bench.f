tests/ddr_cmd_monitor/top/dcm_tb_if.sv
tests/ddr_cmd_monitor/top/dcm_tb_pkg.sv
tests/ddr_cmd_monitor/top/tb_ddr_cmd_monitor.sv
