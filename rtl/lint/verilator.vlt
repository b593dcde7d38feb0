`verilator_config
// Waivers for Verilator -Wall, each with its reason
// The shared package also carries constants for software, the documents and the testbench
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gnl_pkg.sv"
// The L1-only part builds no L5 mitigation, so gnl_fe's L5 samples stay unread there
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/gnl_top.sv" -match "*'fe_l5'*"
