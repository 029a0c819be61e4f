// top: ost_skew_update_tb
rtl/ost_pkg.sv
rtl/skew/ost_skew_pkg.sv
rtl/skew/ost_skew_update_pkg.sv
rtl/skew/ost_skew_block_if.sv
rtl/skew/ost_skew_update_if.sv
rtl/skew/ost_skew_ctrl_if.sv
rtl/ost_divider.sv
rtl/skew/ost_skew_update_mul.sv
rtl/skew/ost_skew_update_ratio.sv
rtl/skew/ost_skew_update_program.sv
rtl/skew/ost_skew_update_engine.sv
rtl/skew/ost_skew_update.sv
rtl/skew/checkers/ost_skew_update_checker.sv
dv/skew/unit/update/ost_skew_update_tb.sv
