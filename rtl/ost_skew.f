// library modules shared with the INL engine
rtl/ost_pkg.sv
rtl/ost_divider.sv

// packages and interfaces
rtl/skew/ost_skew_pkg.sv
rtl/skew/ost_skew_coef_pkg.sv
rtl/skew/ost_skew_update_pkg.sv
rtl/skew/ost_skew_commit_if.sv
rtl/skew/ost_skew_word_if.sv
rtl/skew/ost_skew_block_if.sv
rtl/skew/ost_skew_update_if.sv
rtl/skew/ost_skew_host_if.sv
rtl/skew/ost_skew_ctrl_if.sv

// correction path
rtl/skew/ost_skew_fir_select.sv
rtl/skew/ost_skew_fir_filter.sv
rtl/skew/ost_skew_fir_slot.sv
rtl/skew/ost_skew_fir.sv

// statistics
rtl/skew/ost_skew_stats_acc.sv
rtl/skew/ost_skew_stats.sv

// update
rtl/skew/ost_skew_update_mul.sv
rtl/skew/ost_skew_update_ratio.sv
rtl/skew/ost_skew_update_program.sv
rtl/skew/ost_skew_update_engine.sv
rtl/skew/ost_skew_update.sv

// parameter sets and registers
rtl/skew/ost_skew_params.sv
rtl/skew/ost_skew_regs.sv

rtl/skew/ost_skew_top.sv
