SUITES += csr
csr_DIR     := dv/unit/csr
csr_TOP     := tb_lh_csr
csr_FILES   := rtl/pkg/lh_pkg.sv rtl/ptp/lh_parse_pkg.sv rtl/ptp/lh_tstx_pkg.sv rtl/ptp/lh_engine_pkg.sv rtl/servo/lh_servo_pkg.sv rtl/pps/lh_pps_pkg.sv rtl/csr/csr.f dv/unit/csr/tb_lh_csr.sv
csr_MODULES := test_lh_csr test_lh_csr_pdelay
csr_DUT     := lh_csr
csr_SEEDS   := 1 2
