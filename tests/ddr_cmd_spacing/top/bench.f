tests/ddr_cmd_spacing/top/dcs_tb_if.sv
tests/ddr_cmd_spacing/top/dcs_tb_pkg.sv
tests/ddr_cmd_spacing/top/tb_ddr_cmd_spacing.sv
