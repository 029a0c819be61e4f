rtl/ost_pkg.sv
rtl/ost_map_if.sv
rtl/ost_table_ctrl_if.sv
rtl/ost_hist_ctrl_if.sv
rtl/ost_solve_ctrl_if.sv
rtl/ost_build_ctrl_if.sv
rtl/ost_ingress_ctrl_if.sv
rtl/ost_table_host_if.sv
rtl/ost_hist_host_if.sv
rtl/ost_seq.sv
rtl/ost_regs.sv
dv/formal/ost_seq_formal.sv
