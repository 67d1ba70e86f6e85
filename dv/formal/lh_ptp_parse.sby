# lh_ptp_parse: one outcome per frame, counted once, by k-induction
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top lh_ptp_parse lh_pkg.sv lh_parse_pkg.sv lh_ptp_parse_hdr.sv lh_ptp_parse_cnt.sv lh_ptp_parse.sv lh_ptp_parse_fv.sv
prep -top lh_ptp_parse

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/ptp/lh_parse_pkg.sv
../../rtl/ptp/lh_ptp_parse_hdr.sv
../../rtl/ptp/lh_ptp_parse_cnt.sv
../../rtl/ptp/lh_ptp_parse.sv
lh_ptp_parse_fv.sv
