# dcm_pend_queue: k-induction proofs of the one-expression properties in
# dcm_pend_queue_props.sv, at the default parameters and at the small set.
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
default: read_slang -I. dcm_pend_queue.v dcm_pend_queue_props.sv --top dcm_pend_queue
small: read_slang -I. dcm_pend_queue.v dcm_pend_queue_props.sv --top dcm_pend_queue -G PEND_DEPTH=4 -G BANKS=8 -G BA_W=3 -G OCC_W=3
prep -top dcm_pend_queue

[files]
../../rtl/dcm_defs.vh
../../rtl/dcm_pend_queue.v
dcm_pend_queue_props.sv
