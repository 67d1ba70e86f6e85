# The closed-loop runs in peer-to-peer mode, one simulation each, so that they run side by side
SUITES += sync_p2p sync_p2p_neg sync_p2p_var
sync_p2p_DIR     := dv/tests/sync_p2p
sync_p2p_TOP     := tb_lh_tsu
sync_p2p_FILES   := rtl/lh_tsu.f dv/tb/tb_lh_tsu.sv
sync_p2p_MODULES := test_p2p_plus
sync_p2p_DUT     := lh_tsu
sync_p2p_SEEDS   := 1
sync_p2p_neg_DIR     := dv/tests/sync_p2p
sync_p2p_neg_TOP     := tb_lh_tsu
sync_p2p_neg_FILES   := rtl/lh_tsu.f dv/tb/tb_lh_tsu.sv
sync_p2p_neg_MODULES := test_p2p_minus
sync_p2p_neg_DUT     := lh_tsu
sync_p2p_neg_SEEDS   := 1
sync_p2p_var_DIR     := dv/tests/sync_p2p
sync_p2p_var_TOP     := tb_lh_tsu
sync_p2p_var_FILES   := rtl/lh_tsu.f dv/tb/tb_lh_tsu.sv
sync_p2p_var_MODULES := test_p2p_var
sync_p2p_var_DUT     := lh_tsu
sync_p2p_var_SEEDS   := 1
# In Verilator's compiled form in make test, as the end-to-end closed-loop suites (build page)
sync_p2p_SIM := verilator
sync_p2p_neg_SIM := verilator
sync_p2p_var_SIM := verilator
sync_p2p_TIMEOUT := 3600
sync_p2p_neg_TIMEOUT := 3600
sync_p2p_var_TIMEOUT := 3600
