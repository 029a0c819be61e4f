rtl/skew/ost_skew_pkg.sv
rtl/skew/ost_skew_stats_acc.sv
dv/skew/formal/ost_skew_acc_formal.sv
