rtl/pkg/lh_pkg.sv
-f rtl/common/common.f
-f rtl/tod/tod.f
-f rtl/ts/ts.f
-f rtl/ptp/parse.f
-f rtl/ptp/tstx.f
-f rtl/ptp/engine.f
-f rtl/servo/servo.f
-f rtl/pps/pps.f
-f rtl/match/match.f
-f rtl/hist/hist.f
-f rtl/dma/dma.f
-f rtl/csr/csr.f
rtl/top/lh_tsu.sv
