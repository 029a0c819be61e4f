rtl/skew/ost_skew_pkg.sv
rtl/skew/ost_skew_block_if.sv
rtl/skew/ost_skew_host_if.sv
rtl/skew/ost_skew_ctrl_if.sv
rtl/skew/ost_skew_regs.sv
dv/skew/formal/ost_skew_regs_formal.sv
