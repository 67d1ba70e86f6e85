# lh_msg_stamp: one stamp per accepted event at the fixed latency, by k-induction
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang --top lh_msg_stamp lh_pkg.sv lh_fifo.sv lh_ts_add.sv lh_ts_sub.sv lh_msg_stamp.sv lh_msg_stamp_fv.sv
prep -top lh_msg_stamp

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/common/lh_fifo.sv
../../rtl/common/lh_ts_add.sv
../../rtl/common/lh_ts_sub.sv
../../rtl/ts/lh_msg_stamp.sv
lh_msg_stamp_fv.sv
