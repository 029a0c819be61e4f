rtl/ost_pkg.sv
rtl/ost_tap_if.sv
rtl/ost_hist_ctrl_if.sv
rtl/ost_hist_read_if.sv
rtl/ost_hist_host_if.sv
rtl/ost_ram_1r1w.sv
-f dv/macros/macros.f
rtl/ost_hist_pipe.sv
rtl/ost_hist.sv
rtl/checkers/ost_hist_checker.sv
dv/unit/hist/hist_env.sv
dv/unit/hist/tb_hist.sv
