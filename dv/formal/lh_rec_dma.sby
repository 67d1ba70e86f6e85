# lh_rec_dma: loss accounting and writes outstanding at the AXI ports, by k-induction with four sub-units cut
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -D REC_DMA_CUT --top lh_rec_dma lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rec_dma_burst.sv lh_rec_dma.sv lh_rec_dma_fv.sv
setundef -undriven -anyseq
prep -top lh_rec_dma

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/dma/lh_rec_dma_pkg.sv
../../rtl/common/lh_fifo.sv
../../rtl/dma/lh_rec_dma_burst.sv
../../rtl/dma/lh_rec_dma.sv
lh_rec_dma_fv.sv
