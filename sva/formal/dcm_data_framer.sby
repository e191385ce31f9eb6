# dcm_data_framer: k-induction proofs of the one-expression properties in
# dcm_data_framer_props.sv, at the default parameters and at the small set.
# bitwuzla: yices needs about 100 s for the induction step at PEND_DEPTH=8.
[tasks]
default
small

[options]
mode prove
depth 4
timeout 120

[engines]
smtbmc bitwuzla

[script]
default: read_slang -I. dcm_data_framer.v dcm_data_framer_props.sv --top dcm_data_framer
small: read_slang -I. dcm_data_framer.v dcm_data_framer_props.sv --top dcm_data_framer -G PEND_DEPTH=4
prep -top dcm_data_framer

[files]
../../rtl/dcm_defs.vh
../../rtl/dcm_data_framer.v
dcm_data_framer_props.sv
