# lh_lane_route: exactly-once delivery in order and the round-robin bound, by k-induction
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang --top lh_lane_route lh_pkg.sv lh_rr_arb.sv lh_lane_route.sv lh_rr_arb_fv.sv lh_lane_route_fv.sv
prep -top lh_lane_route

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/common/lh_rr_arb.sv
../../rtl/ts/lh_lane_route.sv
lh_rr_arb_fv.sv
lh_lane_route_fv.sv
