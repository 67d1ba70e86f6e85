# lh_rec_dma_ramq: count, valid and order through the flop RAM and the prefetch buffer, by k-induction
[tasks]
d4
d8
cover

[options]
d4: mode prove
d4: depth 8
d8: mode prove
d8: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
d4: read_slang -G WIDTH=8 -G DEPTH=4 --top lh_rec_dma_ramq lh_fifo.sv lh_ram_1r1w.sv lh_rec_dma_ramq.sv lh_rec_dma_ramq_fv.sv
d8: read_slang -G WIDTH=259 -G DEPTH=8 --top lh_rec_dma_ramq lh_fifo.sv lh_ram_1r1w.sv lh_rec_dma_ramq.sv lh_rec_dma_ramq_fv.sv
cover: read_slang -G WIDTH=8 -G DEPTH=4 --top lh_rec_dma_ramq lh_fifo.sv lh_ram_1r1w.sv lh_rec_dma_ramq.sv lh_rec_dma_ramq_fv.sv
prep -top lh_rec_dma_ramq

[files]
../../rtl/common/lh_fifo.sv
../../rtl/common/lh_ram_1r1w.sv
../../rtl/dma/lh_rec_dma_ramq.sv
lh_rec_dma_ramq_fv.sv
