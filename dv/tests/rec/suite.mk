# rec runs at one seed, because every line and branch arm it reaches at seed 1 is reached by the other suites
# too (coverage page). rec_SEEDS='1 2' runs both seeds.
SUITES += rec rec_long
rec_DIR     := dv/tests/rec
rec_TOP     := tb_lh_tsu
rec_FILES   := rtl/lh_tsu.f dv/tb/tb_lh_tsu.sv
rec_MODULES := test_match test_hist test_dma test_ring_size test_target1 test_irq
rec_DUT     := lh_tsu
rec_SEEDS   := 1
# The line-skew, ring-fill sweep and snapshot-time tests run long, so they have a suite of their own that runs
# beside the first
rec_long_DIR     := dv/tests/rec
rec_long_TOP     := tb_lh_tsu
rec_long_FILES   := rtl/lh_tsu.f dv/tb/tb_lh_tsu.sv
rec_long_MODULES := test_snap_time test_line_skew test_ring_snapshot
rec_long_DUT     := lh_tsu
rec_long_SEEDS   := 1 2
