# M21: the reset value of chk_set_r is never seen, because every read of it is qualified by chk_valid_r
[gold]
read_slang -D SYNTHESIS --top lh_tod_step gold/rtl/pkg/lh_pkg.sv gold/rtl/tod/lh_tod_step.sv
prep -top lh_tod_step
memory_map
async2sync

[gate]
read_slang -D SYNTHESIS --top lh_tod_step gate/rtl/pkg/lh_pkg.sv gate/rtl/tod/lh_tod_step.sv
prep -top lh_tod_step
memory_map
async2sync

[match *]
gold-nomatch chk_set_r
gold-nomatch chk_valid_r
gold-nomatch cap_valid_r
gold-nomatch chk_refuse
gold-nomatch refused_chk

[collect *]
join *

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
