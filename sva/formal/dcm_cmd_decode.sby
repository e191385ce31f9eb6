# dcm_cmd_decode: k-induction proof of the one-expression property in
# dcm_cmd_decode_props.sv over the decoder and the bank tracker together, at
# the default parameters and at the small set.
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
default: read_slang -I. dcm_cmd_decode.v dcm_bank_tracker.v dcm_cmd_decode_props.sv --top dcm_cmd_decode_props
small: read_slang -I. dcm_cmd_decode.v dcm_bank_tracker.v dcm_cmd_decode_props.sv --top dcm_cmd_decode_props -G BANKS=8 -G BA_W=3
prep -top dcm_cmd_decode_props

[files]
../../rtl/dcm_defs.vh
../../rtl/dcm_cmd_decode.v
../../rtl/dcm_bank_tracker.v
dcm_cmd_decode_props.sv
