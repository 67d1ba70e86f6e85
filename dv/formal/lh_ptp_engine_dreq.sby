# lh_ptp_engine_dreq: one outstanding Delay_Req, ended by the timeout register, by k-induction
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --top lh_ptp_engine_dreq lh_pkg.sv lh_engine_pkg.sv lh_ptp_engine_dreq.sv lh_ptp_engine_dreq_fv.sv
prep -top lh_ptp_engine_dreq

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/ptp/lh_engine_pkg.sv
../../rtl/ptp/lh_ptp_engine_dreq.sv
lh_ptp_engine_dreq_fv.sv
