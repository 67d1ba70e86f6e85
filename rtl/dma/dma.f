rtl/dma/lh_rec_dma_pkg.sv
rtl/dma/lh_rec_dma_srcq.sv
rtl/dma/lh_rec_dma_intake.sv
rtl/dma/lh_rec_dma_ramq.sv
rtl/dma/lh_rec_dma_fetch.sv
rtl/dma/lh_rec_dma_burst.sv
rtl/dma/lh_rec_dma_cpl.sv
rtl/dma/lh_rec_dma.sv
