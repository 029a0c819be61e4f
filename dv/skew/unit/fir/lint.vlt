`verilator_config
// the package and the settings interface serve every unit, and this build holds only one
lint_off -rule UNUSEDPARAM -file "*/ost_skew_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/ost_skew_ctrl_if.sv"
