// top: tb_ost_regs
rtl/ost_pkg.sv
rtl/ost_map_if.sv
rtl/ost_table_host_if.sv
rtl/ost_table_ctrl_if.sv
rtl/ost_ingress_ctrl_if.sv
rtl/ost_hist_ctrl_if.sv
rtl/ost_hist_host_if.sv
rtl/ost_solve_ctrl_if.sv
rtl/ost_build_ctrl_if.sv
rtl/ost_seq.sv
rtl/ost_regs.sv
rtl/checkers/ost_seq_checker.sv
rtl/checkers/ost_regs_checker.sv
dv/unit/regs/tb_ost_regs.sv
