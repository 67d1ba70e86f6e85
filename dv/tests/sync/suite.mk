# The closed-loop target runs are long, so each gets a suite (one simulation per seed) of its own. All three
# run at one seed, because every line and branch arm they reach at seed 1 is reached by the other suites too
# (coverage page). sync_SEEDS='1 2' runs both seeds.
SUITES += sync sync_var sync_reset
sync_DIR     := dv/tests/sync
sync_TOP     := tb_lh_tsu
sync_FILES   := rtl/lh_tsu.f dv/tb/tb_lh_tsu.sv
sync_MODULES := test_target2
sync_DUT     := lh_tsu
sync_SEEDS   := 1
sync_var_DIR     := dv/tests/sync
sync_var_TOP     := tb_lh_tsu
sync_var_FILES   := rtl/lh_tsu.f dv/tb/tb_lh_tsu.sv
sync_var_MODULES := test_target3
sync_var_DUT     := lh_tsu
sync_var_SEEDS   := 1
sync_reset_DIR     := dv/tests/sync
sync_reset_TOP     := tb_lh_tsu
sync_reset_FILES   := rtl/lh_tsu.f dv/tb/tb_lh_tsu.sv
sync_reset_MODULES := test_reset_locked
sync_reset_DUT     := lh_tsu
sync_reset_SEEDS   := 1
sync_TIMEOUT := 3600
sync_var_TIMEOUT := 3600
sync_reset_TIMEOUT := 3600
sync_SIM := verilator
sync_var_SIM := verilator
sync_reset_SIM := verilator
