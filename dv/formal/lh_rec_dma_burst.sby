# lh_rec_dma_burst: outstanding bursts, exactly-once writing of queued records and the AXI4 write rules, by k-induction
[tasks]
bounds
records
cover
axi
axi_reset
cover_axi

[options]
bounds: mode prove
bounds: depth 4
records: mode prove
records: depth 2
cover: mode cover
cover: depth 36
axi: mode prove
axi: depth 4
axi_reset: mode bmc
axi_reset: depth 4
cover_axi: mode cover
cover_axi: depth 24

[engines]
smtbmc bitwuzla

[script]
bounds: read_slang --top lh_rec_dma_burst lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rec_dma_burst.sv lh_rec_dma_burst_fv.sv
records: read_slang -D BURST_RECORDS --top lh_rec_dma_burst lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rec_dma_burst.sv lh_rec_dma_burst_fv.sv
cover: read_slang -D BURST_RECORDS --top lh_rec_dma_burst lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rec_dma_burst.sv lh_rec_dma_burst_fv.sv
axi: read_slang -D BURST_AXI --top lh_rec_dma_burst lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rec_dma_burst.sv lh_rec_dma_burst_fv.sv
axi_reset: read_slang -D BURST_AXI_RESET --top lh_rec_dma_burst lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rec_dma_burst.sv lh_rec_dma_burst_fv.sv
cover_axi: read_slang -D BURST_AXI --top lh_rec_dma_burst lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rec_dma_burst.sv lh_rec_dma_burst_fv.sv
prep -top lh_rec_dma_burst

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/dma/lh_rec_dma_pkg.sv
../../rtl/common/lh_fifo.sv
../../rtl/dma/lh_rec_dma_burst.sv
lh_rec_dma_burst_fv.sv
