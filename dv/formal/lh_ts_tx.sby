# lh_ts_tx: one frame at a time and one report per request of every kind within the stated bound, the request
# order and the Follow_Up rule, at any register write rate, by k-induction
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 32

[engines]
smtbmc bitwuzla

[script]
read_slang --top lh_ts_tx lh_pkg.sv lh_ts_add.sv lh_tstx_pkg.sv lh_ts_tx_csum.sv lh_ts_tx_frame.sv lh_ts_tx.sv lh_ts_tx_fv.sv
prep -top lh_ts_tx

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/common/lh_ts_add.sv
../../rtl/ptp/lh_tstx_pkg.sv
../../rtl/ptp/lh_ts_tx_csum.sv
../../rtl/ptp/lh_ts_tx_frame.sv
../../rtl/ptp/lh_ts_tx.sv
lh_ts_tx_fv.sv
