# dcm_bank_tracker: k-induction proofs of the one-expression properties in
# dcm_bank_tracker_props.sv, at the default parameters and at the small set.
[tasks]
default
small

[options]
mode prove
depth 4
timeout 120

[engines]
smtbmc yices

[script]
default: read_slang -I. dcm_bank_tracker.v dcm_bank_tracker_props.sv --top dcm_bank_tracker
small: read_slang -I. dcm_bank_tracker.v dcm_bank_tracker_props.sv --top dcm_bank_tracker -G BANKS=8 -G BA_W=3
prep -top dcm_bank_tracker

[files]
../../rtl/dcm_defs.vh
../../rtl/dcm_bank_tracker.v
dcm_bank_tracker_props.sv
