# lh_rec_dma_cpl: B matching, crediting, write-backs in ring order and errors, by k-induction
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang -G LOG_DEPTH=5 --top lh_rec_dma_cpl lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rec_dma_cpl.sv lh_rec_dma_cpl_fv.sv
prep -top lh_rec_dma_cpl

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/dma/lh_rec_dma_pkg.sv
../../rtl/common/lh_fifo.sv
../../rtl/dma/lh_rec_dma_cpl.sv
lh_rec_dma_cpl_fv.sv
