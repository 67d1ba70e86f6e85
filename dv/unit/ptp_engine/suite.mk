SUITES += ptp_engine
ptp_engine_DIR     := dv/unit/ptp_engine
ptp_engine_TOP     := tb_lh_ptp_engine
ptp_engine_FILES   := rtl/pkg/lh_pkg.sv rtl/common/common.f rtl/ptp/engine.f rtl/csr/lh_csr_pkg.sv \
  rtl/csr/lh_csr_engine.sv dv/unit/ptp_engine/tb_lh_ptp_engine.sv
ptp_engine_MODULES := test_lh_ptp_engine
ptp_engine_DUT     := lh_ptp_engine lh_csr_engine
ptp_engine_SEEDS   := 1 2
