SUITES += stress
stress_DIR     := dv/tests/stress
stress_TOP     := tb_lh_tsu
stress_FILES   := rtl/lh_tsu.f dv/tb/tb_lh_tsu.sv
stress_MODULES := test_stress
stress_DUT     := lh_tsu
stress_SEEDS   := 1 2 3

# Short hard resets in mid-traffic, reduced from the stress test
SUITES += stress_short
stress_short_DIR     := dv/tests/stress
stress_short_TOP     := tb_lh_tsu
stress_short_FILES   := rtl/lh_tsu.f dv/tb/tb_lh_tsu.sv
stress_short_MODULES := test_short_reset
stress_short_DUT     := lh_tsu
stress_short_SEEDS   := 1
