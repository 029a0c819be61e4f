+incdir+dv/tb
dv/tb/ost_tb_pkg.sv
dv/tb/ost_cal_responder.sv
dv/tb/ost_tb.sv
