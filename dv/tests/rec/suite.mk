SUITES += rec
rec_DIR     := dv/tests/rec
rec_TOP     := tb_lh_tsu
rec_FILES   := rtl/lh_tsu.f dv/tb/tb_lh_tsu.sv
rec_MODULES := test_match test_hist test_dma test_target1 test_snap_time test_line_skew test_ring_snapshot
rec_DUT     := lh_tsu
rec_SEEDS   := 1 2
