+incdir+rtl
rtl/dfs_tap.v
rtl/dfs_config.v
rtl/dfs_region_match.v
rtl/dfs_stream_tracker.v
rtl/dfs_status.v
rtl/ddr_frame_addr_seq.v
