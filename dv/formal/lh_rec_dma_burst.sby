# lh_rec_dma_burst: outstanding bursts and exactly-once writing of queued records, by k-induction
[tasks]
bounds
records
cover

[options]
bounds: mode prove
bounds: depth 4
records: mode prove
records: depth 2
cover: mode cover
cover: depth 36

[engines]
smtbmc bitwuzla

[script]
bounds: read_slang --top lh_rec_dma_burst lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rec_dma_burst.sv lh_rec_dma_burst_fv.sv
records: read_slang -D BURST_RECORDS --top lh_rec_dma_burst lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rec_dma_burst.sv lh_rec_dma_burst_fv.sv
cover: read_slang -D BURST_RECORDS --top lh_rec_dma_burst lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rec_dma_burst.sv lh_rec_dma_burst_fv.sv
prep -top lh_rec_dma_burst

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/dma/lh_rec_dma_pkg.sv
../../rtl/common/lh_fifo.sv
../../rtl/dma/lh_rec_dma_burst.sv
lh_rec_dma_burst_fv.sv
