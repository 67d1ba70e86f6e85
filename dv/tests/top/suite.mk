SUITES += top
top_DIR     := dv/tests/top
top_TOP     := tb_lh_tsu
top_FILES   := rtl/lh_tsu.f dv/tb/tb_lh_tsu.sv
top_MODULES := test_reset test_csr test_stamp test_stamp_corners test_csr_timing test_pps test_csr_map test_hist_top
top_DUT     := lh_tsu
top_SEEDS   := 1 2
