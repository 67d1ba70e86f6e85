SUITES += pdelay_resp
pdelay_resp_DIR     := dv/unit/pdelay_resp
pdelay_resp_TOP     := tb_lh_ptp_pdelay_resp
pdelay_resp_FILES   := rtl/pkg/lh_pkg.sv rtl/ptp/lh_engine_pkg.sv rtl/ptp/lh_ptp_pdelay_resp.sv \
  dv/formal/lh_ptp_pdelay_resp_sva.sv dv/unit/pdelay_resp/tb_lh_ptp_pdelay_resp.sv
pdelay_resp_MODULES := test_lh_ptp_pdelay_resp
pdelay_resp_DUT     := lh_ptp_pdelay_resp
pdelay_resp_SEEDS   := 1 2
