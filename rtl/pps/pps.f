rtl/pps/lh_pps_pkg.sv
rtl/pps/lh_pps.sv
