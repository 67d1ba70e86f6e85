# lh_rec_dma_srcq: record outcomes, loss counts and order, by k-induction at depths 4 and 16
[tasks]
d4
d16
cover

[options]
d4: mode prove
d4: depth 12
d16: mode prove
d16: depth 6
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
d4: read_slang -G DEPTH=4 --top lh_rec_dma_srcq lh_pkg.sv lh_fifo.sv lh_rec_dma_srcq.sv lh_fifo_fv.sv lh_rec_dma_srcq_fv.sv
d16: read_slang -G DEPTH=16 --top lh_rec_dma_srcq lh_pkg.sv lh_fifo.sv lh_rec_dma_srcq.sv lh_fifo_fv.sv lh_rec_dma_srcq_fv.sv
cover: read_slang -G DEPTH=4 --top lh_rec_dma_srcq lh_pkg.sv lh_fifo.sv lh_rec_dma_srcq.sv lh_fifo_fv.sv lh_rec_dma_srcq_fv.sv
prep -top lh_rec_dma_srcq

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/common/lh_fifo.sv
../../rtl/dma/lh_rec_dma_srcq.sv
lh_fifo_fv.sv
lh_rec_dma_srcq_fv.sv
