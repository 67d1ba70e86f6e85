SUITES += pps
pps_DIR     := dv/unit/pps
pps_TOP     := tb_lh_pps
pps_FILES   := rtl/pkg/lh_pkg.sv rtl/common/common.f rtl/csr/lh_csr_pkg.sv rtl/pps/pps.f rtl/csr/lh_csr_pps.sv \
  dv/unit/pps/tb_lh_pps.sv
pps_MODULES := test_lh_pps_power_up test_lh_pps
pps_DUT     := lh_pps lh_csr_pps
pps_SEEDS   := 1 2
