// top: ost_skew_params_tb
rtl/skew/ost_skew_pkg.sv
rtl/skew/ost_skew_commit_if.sv
rtl/skew/ost_skew_update_if.sv
rtl/skew/ost_skew_host_if.sv
rtl/skew/ost_skew_ctrl_if.sv
rtl/skew/ost_skew_block_if.sv
rtl/skew/ost_skew_params.sv
rtl/skew/ost_skew_regs.sv
rtl/skew/checkers/ost_skew_params_checker.sv
rtl/skew/checkers/ost_skew_regs_checker.sv
dv/skew/unit/params/ost_skew_params_tb.sv
