# lh_ptp_pdelay_req: one exchange at a time, each taken request ending in exactly one outcome within a bound,
# by k-induction at a 4-bit timer
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 16
cover: mode cover
cover: depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -G TIMER_W=4 --top lh_ptp_pdelay_req lh_pkg.sv lh_engine_pkg.sv lh_ptp_pdelay_req_calc.sv lh_ptp_pdelay_req.sv lh_ptp_pdelay_req_fv.sv
prep -top lh_ptp_pdelay_req

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/ptp/lh_engine_pkg.sv
../../rtl/ptp/lh_ptp_pdelay_req_calc.sv
../../rtl/ptp/lh_ptp_pdelay_req.sv
lh_ptp_pdelay_req_fv.sv
