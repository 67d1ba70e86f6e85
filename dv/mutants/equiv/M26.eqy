# M26: the extra loop pass writes an element past the end of the credit weights, which is ignored
[gold]
read_slang --keep-hierarchy -D SYNTHESIS --top lh_rec_dma_cpl gold/rtl/pkg/lh_pkg.sv gold/rtl/common/lh_fifo.sv gold/rtl/common/lh_ram_1r1w.sv gold/rtl/common/lh_rr_arb.sv macros_blackbox.sv gold/rtl/dma/lh_rec_dma_pkg.sv gold/rtl/dma/lh_rec_dma_srcq.sv gold/rtl/dma/lh_rec_dma_intake.sv gold/rtl/dma/lh_rec_dma_ramq.sv gold/rtl/dma/lh_rec_dma_fetch.sv gold/rtl/dma/lh_rec_dma_burst.sv gold/rtl/dma/lh_rec_dma_cpl.sv gold/rtl/dma/lh_rec_dma.sv
blackbox lh_fifo*
prep -flatten -top lh_rec_dma_cpl
memory_map
async2sync

[gate]
read_slang --keep-hierarchy -D SYNTHESIS --top lh_rec_dma_cpl gate/rtl/pkg/lh_pkg.sv gate/rtl/common/lh_fifo.sv gate/rtl/common/lh_ram_1r1w.sv gate/rtl/common/lh_rr_arb.sv macros_blackbox.sv gate/rtl/dma/lh_rec_dma_pkg.sv gate/rtl/dma/lh_rec_dma_srcq.sv gate/rtl/dma/lh_rec_dma_intake.sv gate/rtl/dma/lh_rec_dma_ramq.sv gate/rtl/dma/lh_rec_dma_fetch.sv gate/rtl/dma/lh_rec_dma_burst.sv gate/rtl/dma/lh_rec_dma_cpl.sv gate/rtl/dma/lh_rec_dma.sv
blackbox lh_fifo*
prep -flatten -top lh_rec_dma_cpl
memory_map
async2sync

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
