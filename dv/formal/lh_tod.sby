# lh_tod: forward time, the slew bound, whole snapshots and the elapsed count, by k-induction
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --top lh_tod lh_pkg.sv lh_tod_less.sv lh_tod_step.sv lh_tod_counter.sv lh_tod_elapsed.sv lh_tod.sv lh_tod_fv.sv
prep -top lh_tod

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/tod/lh_tod_less.sv
../../rtl/tod/lh_tod_step.sv
../../rtl/tod/lh_tod_counter.sv
../../rtl/tod/lh_tod_elapsed.sv
../../rtl/tod/lh_tod.sv
lh_tod_fv.sv
