SUITES += tod
tod_DIR     := dv/unit/tod
tod_TOP     := tb_lh_tod
tod_FILES   := rtl/pkg/lh_pkg.sv rtl/tod/tod.f dv/unit/tod/tb_lh_tod.sv
tod_MODULES := test_lh_tod
tod_DUT     := lh_tod
tod_SEEDS   := 1 2
