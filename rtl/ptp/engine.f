rtl/ptp/lh_engine_pkg.sv
rtl/ptp/lh_ptp_engine_rx.sv
rtl/ptp/lh_ptp_engine_dreq.sv
rtl/ptp/lh_ptp_engine_arith.sv
rtl/ptp/lh_ptp_engine_out.sv
rtl/ptp/lh_ptp_pdelay_req_calc.sv
rtl/ptp/lh_ptp_pdelay_req.sv
rtl/ptp/lh_ptp_pdelay_resp.sv
rtl/ptp/lh_ptp_pdelay.sv
rtl/ptp/lh_ptp_engine.sv
