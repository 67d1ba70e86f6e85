# lh_rec_dma_intake: matcher priority, stopped ring, main FIFO room and staging, by k-induction
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang --top lh_rec_dma_intake lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rr_arb.sv lh_rec_dma_srcq.sv lh_rec_dma_intake.sv lh_rr_arb_fv.sv lh_rec_dma_intake_fv.sv
prep -top lh_rec_dma_intake

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/dma/lh_rec_dma_pkg.sv
../../rtl/common/lh_fifo.sv
../../rtl/common/lh_rr_arb.sv
../../rtl/dma/lh_rec_dma_srcq.sv
../../rtl/dma/lh_rec_dma_intake.sv
lh_rr_arb_fv.sv
lh_rec_dma_intake_fv.sv
