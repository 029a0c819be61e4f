+incdir+dv/tb
dv/tb/ost_tb_pkg.sv
dv/tb/ost_cal_responder.sv
dv/tb/ost_tb.sv
dv/tb/cover/ost_ingress_cover.sv
dv/tb/cover/ost_tables_cover.sv
dv/tb/cover/ost_hist_cover.sv
dv/tb/cover/ost_seq_cover.sv
dv/tb/cover/ost_regs_cover.sv
