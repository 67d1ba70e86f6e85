SUITES += ts_tx
ts_tx_DIR     := dv/unit/ts_tx
ts_tx_TOP     := tb_lh_ts_tx
ts_tx_FILES   := rtl/pkg/lh_pkg.sv rtl/common/common.f rtl/csr/lh_csr_pkg.sv rtl/ptp/tstx.f \
  rtl/csr/lh_csr_tstx.sv dv/unit/ts_tx/tb_lh_ts_tx.sv
ts_tx_MODULES := test_lh_ts_tx
ts_tx_DUT     := lh_ts_tx lh_csr_tstx
ts_tx_SEEDS   := 1 2
