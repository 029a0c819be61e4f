`verilator_config
// the measure is the RTL alone
coverage_off -file "dv/*"
coverage_off -file "rtl/skew/checkers/*"
