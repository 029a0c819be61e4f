rtl/skew/ost_skew_pkg.sv
rtl/skew/ost_skew_commit_if.sv
rtl/skew/ost_skew_word_if.sv
rtl/skew/ost_skew_block_if.sv
rtl/skew/ost_skew_ctrl_if.sv
rtl/skew/ost_skew_stats_acc.sv
rtl/skew/ost_skew_stats.sv
dv/skew/formal/ost_skew_stats_formal.sv
