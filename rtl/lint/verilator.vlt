`verilator_config
// Assertions sample the asynchronous reset in their disable condition
lint_off -rule SYNCASYNCNET
// The package holds parameters of both builds, and each build uses a part
lint_off -rule UNUSEDPARAM -file "*/swl_lpm_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/swl_flow_pkg.sv"
