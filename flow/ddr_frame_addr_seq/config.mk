# OpenROAD flow settings for ddr_frame_addr_seq on IHP SG13G2 (make synth, make pnr).
export DESIGN_NAME     = ddr_frame_addr_seq
export DESIGN_NICKNAME = ddr_frame_addr_seq
export PLATFORM        = ihp-sg13g2

export VERILOG_FILES = $(addprefix $(DESIGN_HOME)/,$(shell grep '\.v$$' $(DESIGN_HOME)/rtl/ddr_frame_addr_seq.f))
export VERILOG_INCLUDE_DIRS = $(DESIGN_HOME)/rtl
export SDC_FILE      = $(DESIGN_HOME)/flow/ddr_frame_addr_seq/constraint.sdc

# slang front end reads the Verilog-2005 sources as written; -noabc keeps the
# region compares, the next-address adder and the counters from collapsing
# into slow ripple chains.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export CORNERS            = slow fast

# About 1,000 flops: a 40 % utilisation keeps routing easy; IHP's power ring
# needs a core of at least 100 um.
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
export USE_FILL         = 1
export TNS_END_PERCENT  = 100
