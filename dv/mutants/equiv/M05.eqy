# M05: the descriptor error address and response are read only in the cycle after an error response, which both versions load alike
[gold]
read_slang --keep-hierarchy -D SYNTHESIS --top lh_rec_dma gold/rtl/pkg/lh_pkg.sv gold/rtl/common/lh_fifo.sv gold/rtl/common/lh_ram_1r1w.sv gold/rtl/common/lh_rr_arb.sv macros_blackbox.sv gold/rtl/dma/lh_rec_dma_pkg.sv gold/rtl/dma/lh_rec_dma_srcq.sv gold/rtl/dma/lh_rec_dma_intake.sv gold/rtl/dma/lh_rec_dma_ramq.sv gold/rtl/dma/lh_rec_dma_fetch.sv gold/rtl/dma/lh_rec_dma_burst.sv gold/rtl/dma/lh_rec_dma_cpl.sv gold/rtl/dma/lh_rec_dma.sv
blackbox lh_rec_dma_intake* lh_rec_dma_ramq* lh_rec_dma_burst* lh_rec_dma_cpl*
prep -flatten -top lh_rec_dma
memory_map
async2sync

[gate]
read_slang --keep-hierarchy -D SYNTHESIS --top lh_rec_dma gate/rtl/pkg/lh_pkg.sv gate/rtl/common/lh_fifo.sv gate/rtl/common/lh_ram_1r1w.sv gate/rtl/common/lh_rr_arb.sv macros_blackbox.sv gate/rtl/dma/lh_rec_dma_pkg.sv gate/rtl/dma/lh_rec_dma_srcq.sv gate/rtl/dma/lh_rec_dma_intake.sv gate/rtl/dma/lh_rec_dma_ramq.sv gate/rtl/dma/lh_rec_dma_fetch.sv gate/rtl/dma/lh_rec_dma_burst.sv gate/rtl/dma/lh_rec_dma_cpl.sv gate/rtl/dma/lh_rec_dma.sv
blackbox lh_rec_dma_intake* lh_rec_dma_ramq* lh_rec_dma_burst* lh_rec_dma_cpl*
prep -flatten -top lh_rec_dma
memory_map
async2sync

[match *]
gold-nomatch *rerr
gold-nomatch *o_rerr
gold-nomatch *rerr_addr
gold-nomatch *o_rerr_addr
gold-nomatch *rerr_resp
gold-nomatch *o_rerr_resp
gold-nomatch *error_go

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
