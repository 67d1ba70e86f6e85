rtl/ts/lh_ts_rx.sv
rtl/ts/lh_msg_stamp.sv
rtl/ts/lh_lane_route.sv
