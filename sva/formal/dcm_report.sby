# dcm_report: k-induction proofs of the one-expression properties in
# dcm_report_props.sv, at the default parameters and at the small set.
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
default: read_slang -I. dcm_report.v dcm_report_props.sv --top dcm_report
small: read_slang -I. dcm_report.v dcm_report_props.sv --top dcm_report -G PEND_DEPTH=4 -G BA_W=3
prep -top dcm_report

[files]
../../rtl/dcm_defs.vh
../../rtl/dcm_report.v
dcm_report_props.sv
