rtl/csr/lh_csr_pkg.sv
rtl/csr/lh_csr_axil.sv
rtl/csr/lh_csr_global.sv
rtl/csr/lh_csr_tod.sv
rtl/csr/lh_csr_port.sv
rtl/csr/lh_csr_feed.sv
rtl/csr/lh_csr_dma.sv
rtl/csr/lh_csr.sv
