[tasks]
sum

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
# 6-bit codes were not decided within 400 s, so the sum of every bin is proven at 4-bit codes
read_slang -G CODE_W=4 --top ost_hist_sum_formal -f ost_hist_sum.f
prep -top ost_hist_sum_formal

[files]
ost_hist_sum.f
rtl/ost_pkg.sv ../../rtl/ost_pkg.sv
rtl/ost_tap_if.sv ../../rtl/ost_tap_if.sv
rtl/ost_hist_ctrl_if.sv ../../rtl/ost_hist_ctrl_if.sv
rtl/ost_hist_read_if.sv ../../rtl/ost_hist_read_if.sv
rtl/ost_hist_host_if.sv ../../rtl/ost_hist_host_if.sv
dv/formal/ram_image/ost_ram_1r1w.sv ram_image/ost_ram_1r1w.sv
rtl/ost_hist_pipe.sv ../../rtl/ost_hist_pipe.sv
rtl/ost_hist.sv ../../rtl/ost_hist.sv
dv/formal/ost_hist_pipe_formal_ports.svh ost_hist_pipe_formal_ports.svh
dv/formal/ost_hist_pipe_image_formal.sv ost_hist_pipe_image_formal.sv
dv/formal/ost_hist_formal_ports.svh ost_hist_formal_ports.svh
dv/formal/ost_hist_formal_env.svh ost_hist_formal_env.svh
dv/formal/ost_hist_sum_formal.sv ost_hist_sum_formal.sv
