# lh_fifo: occupancy and order, by k-induction at three shapes in both write styles, and reachability of the covers
[tasks]
d4
d5
d16
cover
d5_late
d16_late
cover_late

[options]
d4: mode prove
d4: depth 8
d5: mode prove
d5: depth 8
d16: mode prove
d16: depth 8
cover: mode cover
cover: depth 12
d5_late: mode prove
d5_late: depth 8
d16_late: mode prove
d16_late: depth 8
cover_late: mode cover
cover_late: depth 12

[engines]
smtbmc bitwuzla

[script]
d4: read_slang -G DEPTH=4 -G WIDTH=4 --top lh_fifo lh_fifo.sv lh_fifo_fv.sv
d5: read_slang -G DEPTH=5 -G WIDTH=4 --top lh_fifo lh_fifo.sv lh_fifo_fv.sv
d16: read_slang -G DEPTH=16 -G WIDTH=8 --top lh_fifo lh_fifo.sv lh_fifo_fv.sv
cover: read_slang -G DEPTH=5 -G WIDTH=4 --top lh_fifo lh_fifo.sv lh_fifo_fv.sv
d5_late: read_slang -G DEPTH=5 -G WIDTH=4 -G LATE_PUSH=1 --top lh_fifo lh_fifo.sv lh_fifo_fv.sv
d16_late: read_slang -G DEPTH=16 -G WIDTH=8 -G LATE_PUSH=1 --top lh_fifo lh_fifo.sv lh_fifo_fv.sv
cover_late: read_slang -G DEPTH=5 -G WIDTH=4 -G LATE_PUSH=1 --top lh_fifo lh_fifo.sv lh_fifo_fv.sv
prep -top lh_fifo

[files]
../../rtl/common/lh_fifo.sv
lh_fifo_fv.sv
