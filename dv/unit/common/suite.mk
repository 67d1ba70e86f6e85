SUITES += common
common_DIR     := dv/unit/common
common_TOP     := tb_lh_common
common_FILES   := rtl/pkg/lh_pkg.sv rtl/common/common.f dv/unit/common/tb_lh_common.sv
common_MODULES := test_lh_common
common_DUT     := lh_ts_add lh_ts_sub lh_fifo lh_ram_1r1w lh_rr_arb lh_sync2
common_SEEDS   := 1 2
