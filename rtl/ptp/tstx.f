rtl/ptp/lh_tstx_pkg.sv
rtl/ptp/lh_ts_tx_csum.sv
rtl/ptp/lh_ts_tx_frame.sv
rtl/ptp/lh_ts_tx.sv
