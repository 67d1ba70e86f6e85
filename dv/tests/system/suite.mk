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
system_SIM     := verilator

# The step cases, apart from the lock case so that the two long runs go side by side
SUITES += system_steps
system_steps_DIR     := dv/tests/system
system_steps_TOP     := tb_lh_tsu
system_steps_FILES   := rtl/lh_tsu.f dv/tb/tb_lh_tsu.sv
system_steps_MODULES := test_system_steps
system_steps_DUT     := lh_tsu
system_steps_SEEDS   := 1
system_steps_TIMEOUT := 4800
system_steps_SIM     := verilator
