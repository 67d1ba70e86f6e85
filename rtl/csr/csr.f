rtl/csr/lh_csr_pkg.sv
rtl/csr/lh_csr_axil.sv
rtl/csr/lh_csr_global.sv
rtl/csr/lh_csr_tod.sv
rtl/csr/lh_csr_port.sv
rtl/csr/lh_csr_feed.sv
rtl/csr/lh_csr_dma.sv
rtl/csr/lh_csr_parse.sv
rtl/csr/lh_csr_tstx.sv
rtl/csr/lh_csr_engine.sv
rtl/csr/lh_csr_servo.sv
rtl/csr/lh_csr_pps.sv
rtl/csr/lh_csr_pdelay.sv
rtl/csr/lh_csr.sv
