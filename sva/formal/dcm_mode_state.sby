# dcm_mode_state: k-induction proof of the one-expression property in
# dcm_mode_state_props.sv (the unit has no parameters).
[options]
mode prove
depth 4
timeout 120

[engines]
smtbmc yices

[script]
read_slang -I. dcm_mode_state.v dcm_sync_2ff.v dcm_mode_state_props.sv --top dcm_mode_state
prep -top dcm_mode_state

[files]
../../rtl/dcm_defs.vh
../../rtl/dcm_mode_state.v
../../rtl/dcm_sync_2ff.v
dcm_mode_state_props.sv
