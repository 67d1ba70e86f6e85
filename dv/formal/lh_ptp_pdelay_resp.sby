# lh_ptp_pdelay_resp: waiting requests and the order of their answers against a reference, by k-induction
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang --top lh_ptp_pdelay_resp lh_pkg.sv lh_engine_pkg.sv lh_ptp_pdelay_resp.sv lh_ptp_pdelay_resp_fv.sv
prep -top lh_ptp_pdelay_resp

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/ptp/lh_engine_pkg.sv
../../rtl/ptp/lh_ptp_pdelay_resp.sv
lh_ptp_pdelay_resp_fv.sv
