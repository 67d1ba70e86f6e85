# M42: the reset value of lock_gate_r is never seen, because the pulse gate reads it only with enable_r, which resets low and loads in the same cycle
[gold]
read_slang --keep-hierarchy -D SYNTHESIS --top lh_pps gold/rtl/pkg/lh_pkg.sv gold/rtl/common/lh_fifo.sv gold/rtl/common/lh_sync2.sv gold/rtl/pps/lh_pps_pkg.sv gold/rtl/pps/lh_pps.sv
blackbox lh_fifo* lh_sync2*
prep -flatten -top lh_pps
memory_map
async2sync

[gate]
read_slang --keep-hierarchy -D SYNTHESIS --top lh_pps gate/rtl/pkg/lh_pkg.sv gate/rtl/common/lh_fifo.sv gate/rtl/common/lh_sync2.sv gate/rtl/pps/lh_pps_pkg.sv gate/rtl/pps/lh_pps.sv
blackbox lh_fifo* lh_sync2*
prep -flatten -top lh_pps
memory_map
async2sync

[match *]
gold-nomatch lock_gate_r
gold-nomatch enable_r
gold-nomatch allowed

[strategy sby]
use sby
depth 4
engine abc pdr
