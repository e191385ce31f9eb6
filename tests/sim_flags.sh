# Verilator flags shared by every simulation build (make test, coverage,
# mutants): random initial state, assertions on, warnings shown, not fatal.
# Sourced, not run; the include path of the RTL is added by each caller.
VL_BASE_FLAGS="--binary --timing --timescale 1ns/1ps --assert --x-assign unique --x-initial unique -Wall -Wno-fatal -j 2"
