+incdir+rtl
rtl/dcm_sync_2ff.v
rtl/dcm_cmd_decode.v
rtl/dcm_bank_tracker.v
rtl/dcm_mode_state.v
rtl/dcm_pend_queue.v
rtl/dcm_data_framer.v
rtl/dcm_report.v
rtl/dcm_consistency.v
rtl/dcm_status.v
rtl/ddr_cmd_monitor.v
