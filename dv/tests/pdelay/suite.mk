SUITES += pdelay
pdelay_DIR     := dv/tests/pdelay
pdelay_TOP     := tb_lh_tsu
pdelay_FILES   := rtl/lh_tsu.f dv/tb/tb_lh_tsu.sv
pdelay_MODULES := test_pdelay_exchange test_pdelay_meet
pdelay_DUT     := lh_tsu
pdelay_SEEDS   := 1 2
