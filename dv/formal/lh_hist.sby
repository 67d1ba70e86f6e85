# lh_hist: lossless snapshot and clear for a followed bin at 8 bins, by k-induction
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
read_slang -G CNT_W=3 -G BINS=8 --top lh_hist lh_pkg.sv lh_hist_array.sv lh_hist.sv lh_hist_fv.sv
prep -top lh_hist

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/hist/lh_hist_array.sv
../../rtl/hist/lh_hist.sv
lh_hist_fv.sv
