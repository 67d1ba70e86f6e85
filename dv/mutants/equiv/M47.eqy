# M47: at an interval exponent of exactly 0 both branches give slot 0, so the timer period never changes
[gold]
read_slang --keep-hierarchy -D SYNTHESIS --top lh_ptp_pdelay gold/rtl/pkg/lh_pkg.sv gold/rtl/ptp/lh_engine_pkg.sv gold/rtl/ptp/lh_ptp_pdelay_req_calc.sv gold/rtl/ptp/lh_ptp_pdelay_req.sv gold/rtl/ptp/lh_ptp_pdelay_resp.sv gold/rtl/ptp/lh_ptp_pdelay.sv
blackbox lh_ptp_pdelay_req_calc* lh_ptp_pdelay_resp*
prep -flatten -top lh_ptp_pdelay
memory_map
async2sync

[gate]
read_slang --keep-hierarchy -D SYNTHESIS --top lh_ptp_pdelay gate/rtl/pkg/lh_pkg.sv gate/rtl/ptp/lh_engine_pkg.sv gate/rtl/ptp/lh_ptp_pdelay_req_calc.sv gate/rtl/ptp/lh_ptp_pdelay_req.sv gate/rtl/ptp/lh_ptp_pdelay_resp.sv gate/rtl/ptp/lh_ptp_pdelay.sv
blackbox lh_ptp_pdelay_req_calc* lh_ptp_pdelay_resp*
prep -flatten -top lh_ptp_pdelay
memory_map
async2sync

[collect *]
join *

[strategy sby]
use sby
depth 4
engine abc pdr
