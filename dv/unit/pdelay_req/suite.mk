SUITES += pdelay_req
pdelay_req_DIR     := dv/unit/pdelay_req
pdelay_req_TOP     := tb_lh_ptp_pdelay
pdelay_req_FILES   := rtl/pkg/lh_pkg.sv rtl/common/common.f rtl/ptp/engine.f dv/unit/pdelay_req/tb_lh_ptp_pdelay.sv
pdelay_req_MODULES := test_lh_ptp_pdelay_req
pdelay_req_DUT     := lh_ptp_engine
pdelay_req_SEEDS   := 1 2
