rtl/ptp/lh_parse_pkg.sv
rtl/ptp/lh_ptp_parse_hdr.sv
rtl/ptp/lh_ptp_parse_cnt.sv
rtl/ptp/lh_ptp_parse.sv
