# lh_rec_dma_fetch: ring indices and reads in flight, by k-induction
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang --top lh_rec_dma_fetch lh_pkg.sv lh_rec_dma_pkg.sv lh_rec_dma_fetch.sv lh_rec_dma_fetch_fv.sv
prep -top lh_rec_dma_fetch

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/dma/lh_rec_dma_pkg.sv
../../rtl/dma/lh_rec_dma_fetch.sv
lh_rec_dma_fetch_fv.sv
