+incdir+dv/skew/tb
dv/skew/tb/ost_skew_tb_pkg.sv
dv/skew/tb/ost_skew_tb.sv
