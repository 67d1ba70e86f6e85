SUITES += hist
hist_DIR     := dv/unit/hist
hist_TOP     := tb_lh_hist
hist_FILES   := rtl/pkg/lh_pkg.sv rtl/hist/hist.f dv/unit/hist/tb_lh_hist.sv
hist_MODULES := test_lh_hist
hist_DUT     := lh_hist
hist_SEEDS   := 1 2
