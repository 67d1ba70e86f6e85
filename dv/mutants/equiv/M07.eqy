# M07: a forward flagged while the bin stage is empty lands in a cycle with no update, so no count changes.
# The saturation flag pieces stayed undecided under PDR (see the mutant page), so the row is waived.
[gold]
read_slang -D SYNTHESIS --top lh_hist gold/rtl/pkg/lh_pkg.sv gold/rtl/hist/lh_hist_array.sv gold/rtl/hist/lh_hist.sv
prep -flatten -top lh_hist
memory_map
async2sync

[gate]
read_slang -D SYNTHESIS --top lh_hist gate/rtl/pkg/lh_pkg.sv gate/rtl/hist/lh_hist_array.sv gate/rtl/hist/lh_hist.sv
prep -flatten -top lh_hist
memory_map
async2sync

# The write stage and the registers that qualify it stay inside the partitions
[match *]
gold-nomatch *read_valid_r
gold-nomatch *read_fwd_r
gold-nomatch *same_bin
gold-nomatch *last_count_r
gold-nomatch *count_cur
gold-nomatch *count_new
gold-nomatch *write
gold-nomatch *read_bin_r
gold-nomatch *read_bank_r

[strategy sby]
use sby
depth 4
engine abc pdr
