# OpenROAD flow settings for ddr_refresh_auditor on IHP SG13G2 (make synth, make pnr).
export DESIGN_NAME     = ddr_refresh_auditor
export DESIGN_NICKNAME = ddr_refresh_auditor
export PLATFORM        = ihp-sg13g2

export VERILOG_FILES = $(addprefix $(DESIGN_HOME)/,$(shell grep '\.v$$' $(DESIGN_HOME)/rtl/ddr_refresh_auditor.f))
export VERILOG_INCLUDE_DIRS = $(DESIGN_HOME)/rtl
export SDC_FILE      = $(DESIGN_HOME)/flow/ddr_refresh_auditor/constraint.sdc

# slang front end reads the Verilog-2005 sources as written; -noabc keeps the
# timer's, bounds' and counters' adders from collapsing into slow ripple chains.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export CORNERS            = slow fast

# About 2,800 cells: a 40 % utilisation keeps routing easy and gives a core of
# about 300 um, above the 100 um that IHP's power ring needs.
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
export USE_FILL         = 1
export TNS_END_PERCENT  = 100
