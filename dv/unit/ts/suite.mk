SUITES += ts
ts_DIR     := dv/unit/ts
ts_TOP     := tb_lh_ts
ts_FILES   := rtl/pkg/lh_pkg.sv rtl/common/common.f rtl/ts/ts.f dv/unit/ts/tb_lh_ts.sv
ts_MODULES := test_lh_ts
ts_DUT     := tb_lh_ts
ts_SEEDS   := 1 2

SUITES += lane_route
lane_route_DIR     := dv/unit/ts
lane_route_TOP     := tb_lh_lane_route
lane_route_FILES   := rtl/pkg/lh_pkg.sv rtl/common/common.f rtl/ts/ts.f dv/unit/ts/tb_lh_lane_route.sv
lane_route_MODULES := test_lh_lane_route
lane_route_DUT     := lh_lane_route
lane_route_SEEDS   := 1 2
