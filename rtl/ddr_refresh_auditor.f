+incdir+rtl
rtl/dcm_cmd_decode.v
rtl/dra_cmd_in.v
rtl/dra_config.v
rtl/dra_interval_timer.v
rtl/dra_debt_bounds.v
rtl/dra_bank_view.v
rtl/dra_status.v
rtl/ddr_refresh_auditor.v
