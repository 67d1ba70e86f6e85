# One seed, because every line and branch arm the suite reaches at seed 1 is reached by the other top-level
# suites too (coverage page). system_SEEDS='1 2' runs both seeds.
SUITES += system
system_DIR     := dv/tests/system
system_TOP     := tb_lh_tsu
system_FILES   := rtl/lh_tsu.f dv/tb/tb_lh_tsu.sv
system_MODULES := test_system
system_DUT     := lh_tsu
system_SEEDS   := 1
system_TIMEOUT := 4800
