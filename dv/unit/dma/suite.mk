SUITES += dma
dma_DIR     := dv/unit/dma
dma_TOP     := tb_lh_rec_dma
dma_FILES   := rtl/pkg/lh_pkg.sv rtl/common/common.f dv/models/models.f rtl/dma/dma.f dv/unit/dma/tb_lh_rec_dma.sv
dma_MODULES := test_lh_rec_dma
dma_MODULES += test_lh_rec_dma_axi
dma_DUT     := lh_rec_dma
dma_SEEDS   := 1 2
