`verilator_config
// the INL engine's package is compiled only for the default parameter of the shared divider
lint_off -rule UNUSEDPARAM -file "*rtl/ost_pkg.sv"
