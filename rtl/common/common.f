rtl/common/lh_fifo.sv
rtl/common/lh_ram_1r1w.sv
rtl/common/lh_sync2.sv
rtl/common/lh_rr_arb.sv
rtl/common/lh_ts_add.sv
rtl/common/lh_ts_sub.sv
