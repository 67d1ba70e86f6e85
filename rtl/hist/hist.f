rtl/hist/lh_hist_array.sv
rtl/hist/lh_hist.sv
