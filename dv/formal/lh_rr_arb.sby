# lh_rr_arb: grant shape and the round-robin bound, by k-induction for two to five requesters
[tasks]
n2 sizes
n3 sizes
n4 sizes
n5 sizes
cover

[options]
sizes: mode prove
sizes: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc bitwuzla

[script]
n2: read_slang -G N=2 --top lh_rr_arb lh_rr_arb.sv lh_rr_arb_fv.sv
n3: read_slang -G N=3 --top lh_rr_arb lh_rr_arb.sv lh_rr_arb_fv.sv
n4: read_slang -G N=4 --top lh_rr_arb lh_rr_arb.sv lh_rr_arb_fv.sv
n5: read_slang -G N=5 --top lh_rr_arb lh_rr_arb.sv lh_rr_arb_fv.sv
cover: read_slang -G N=4 --top lh_rr_arb lh_rr_arb.sv lh_rr_arb_fv.sv
prep -top lh_rr_arb

[files]
../../rtl/common/lh_rr_arb.sv
lh_rr_arb_fv.sv
