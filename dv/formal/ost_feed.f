rtl/ost_pkg.sv
rtl/ost_word_if.sv
rtl/ost_tap_if.sv
rtl/ost_select_if.sv
rtl/ost_map_if.sv
rtl/ost_ingress_ctrl_if.sv
rtl/ost_hist_ctrl_if.sv
rtl/ost_hist_read_if.sv
rtl/ost_hist_host_if.sv
rtl/ost_table_ctrl_if.sv
rtl/ost_solve_ctrl_if.sv
rtl/ost_build_ctrl_if.sv
dv/formal/ram/ost_ram_1r1w.sv
rtl/ost_sync.sv
rtl/ost_ingress.sv
rtl/ost_hist_pipe.sv
rtl/ost_hist.sv
rtl/ost_seq.sv
dv/formal/ost_feed_formal.sv
