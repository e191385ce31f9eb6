-f rtl/ddr_cmd_monitor.f
-f rtl/ddr_frame_addr_seq.f
tests/ddr_frame_addr_seq/top/dfs_tb_if.sv
tests/ddr_frame_addr_seq/top/dfs_tb_pkg.sv
tests/ddr_frame_addr_seq/system/tb_dfs_system.sv
