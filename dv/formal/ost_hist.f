rtl/ost_pkg.sv
rtl/ost_tap_if.sv
rtl/ost_hist_ctrl_if.sv
rtl/ost_hist_read_if.sv
rtl/ost_hist_host_if.sv
dv/formal/ram/ost_ram_1r1w.sv
rtl/ost_hist_pipe.sv
rtl/ost_hist.sv
dv/formal/ost_hist_pipe_formal.sv
dv/formal/ost_hist_formal.sv
