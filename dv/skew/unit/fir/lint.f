// top: ost_skew_fir_lint
rtl/skew/ost_skew_pkg.sv
rtl/skew/ost_skew_coef_pkg.sv
rtl/skew/ost_skew_commit_if.sv
rtl/skew/ost_skew_word_if.sv
rtl/skew/ost_skew_ctrl_if.sv
rtl/skew/ost_skew_fir_select.sv
rtl/skew/ost_skew_fir_filter.sv
rtl/skew/ost_skew_fir_slot.sv
rtl/skew/ost_skew_fir.sv
rtl/skew/checkers/ost_skew_fir_checker.sv
rtl/skew/checkers/ost_skew_fir_slot_checker.sv
dv/skew/unit/fir/ost_skew_fir_lint.sv
