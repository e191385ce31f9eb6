+incdir+rtl
rtl/dcm_cmd_decode.v
rtl/dcs_cmd_in.v
rtl/dcs_bank_ages.v
rtl/dcs_global_ages.v
rtl/dcs_config.v
rtl/dcs_rule_compare.v
rtl/dcs_viol_fifo.v
rtl/dcs_status.v
rtl/ddr_cmd_spacing.v
