tests/ddr_refresh_auditor/top/dra_tb_if.sv
tests/ddr_refresh_auditor/top/dra_tb_pkg.sv
tests/ddr_refresh_auditor/top/tb_ddr_refresh_auditor.sv
