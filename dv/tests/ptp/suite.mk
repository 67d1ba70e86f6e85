SUITES += ptp
ptp_DIR     := dv/tests/ptp
ptp_TOP     := tb_lh_tsu
ptp_FILES   := rtl/lh_tsu.f dv/tb/tb_lh_tsu.sv
ptp_MODULES := test_parse test_engine test_dreq_regs
ptp_DUT     := lh_tsu
ptp_SEEDS   := 1 2
