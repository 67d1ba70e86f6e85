SUITES += system
system_DIR     := dv/tests/system
system_TOP     := tb_lh_tsu
system_FILES   := rtl/lh_tsu.f dv/tb/tb_lh_tsu.sv
system_MODULES := test_system
system_DUT     := lh_tsu
system_SEEDS   := 1 2
system_TIMEOUT := 4800
