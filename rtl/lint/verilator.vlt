`verilator_config
// Waivers for Verilator -Wall, each with its reason
// The shared package also carries constants for software, the documents and the testbench
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gnl_pkg.sv"
