rtl/pkg/lh_pkg.sv
-f rtl/common/common.f
-f rtl/tod/tod.f
-f rtl/ts/ts.f
-f rtl/match/match.f
-f rtl/hist/hist.f
-f rtl/dma/dma.f
-f rtl/csr/csr.f
rtl/top/lh_tsu.sv
