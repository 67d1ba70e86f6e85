# lh_ab_match at the full window: forwarding and one record per message, by k-induction
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang --top lh_ab_match --blackboxed-module lh_ram_1r1w lh_pkg.sv lh_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv lh_ts_sub.sv lh_match_pkg.sv lh_match_table.sv lh_match_record.sv lh_ab_match.sv lh_ab_match_fv.sv
hierarchy -top lh_ab_match
cutpoint -blackbox
prep -top lh_ab_match

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/common/lh_ram_1r1w.sv
../models/fakeregfile_32x46.sv
../models/fakeregfile_64x64.sv
../../rtl/common/lh_ts_sub.sv
../../rtl/match/lh_match_pkg.sv
../../rtl/match/lh_match_table.sv
../../rtl/match/lh_match_record.sv
../../rtl/match/lh_ab_match.sv
lh_ab_match_fv.sv
