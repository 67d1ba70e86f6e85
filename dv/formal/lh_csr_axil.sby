# lh_csr_axil: AXI4-Lite handshakes and one register access per request, by k-induction
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang --top lh_csr_axil lh_pkg.sv lh_csr_pkg.sv lh_csr_axil.sv lh_csr_axil_fv.sv
prep -top lh_csr_axil

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/csr/lh_csr_pkg.sv
../../rtl/csr/lh_csr_axil.sv
lh_csr_axil_fv.sv
