# lh_ram_1r1w: read of the last write, at the flop shape and the macro tilings in use
[tasks]
flops
tile32x46
tile64x64
tile64x64_deep

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
flops: read_slang -G WIDTH=40 -G DEPTH=64 --top lh_ram_1r1w lh_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv lh_ram_1r1w_fv.sv
tile32x46: read_slang -G WIDTH=259 -G DEPTH=64 --top lh_ram_1r1w lh_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv lh_ram_1r1w_fv.sv
tile64x64: read_slang -G WIDTH=111 -G DEPTH=64 --top lh_ram_1r1w lh_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv lh_ram_1r1w_fv.sv
tile64x64_deep: read_slang -G WIDTH=128 -G DEPTH=4096 --top lh_ram_1r1w lh_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv lh_ram_1r1w_fv.sv
prep -top lh_ram_1r1w

[files]
../../rtl/common/lh_ram_1r1w.sv
../../build/formal/models/fakeregfile_32x46.sv
../../build/formal/models/fakeregfile_64x64.sv
lh_ram_1r1w_fv.sv
