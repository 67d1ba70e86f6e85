`verilator_config
// Waivers for Verilator -Wall on the shipped build, one rule each with its reason

// The shared package also carries register strides, record sources and descriptor rules that the C
// header and the testbench read, so some of its constants have no reader in the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/lh_pkg.sv"
