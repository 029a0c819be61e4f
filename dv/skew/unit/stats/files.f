// top: ost_skew_stats_tb
rtl/skew/ost_skew_pkg.sv
rtl/skew/ost_skew_word_if.sv
rtl/skew/ost_skew_commit_if.sv
rtl/skew/ost_skew_ctrl_if.sv
rtl/skew/ost_skew_block_if.sv
rtl/skew/ost_skew_stats_acc.sv
rtl/skew/ost_skew_stats.sv
rtl/skew/checkers/ost_skew_stats_checker.sv
dv/skew/unit/stats/ost_skew_stats_tb.sv
