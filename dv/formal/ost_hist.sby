[tasks]
count
wait
cover

[options]
mode prove
count: depth 12
cover: mode cover
cover: depth 72

[engines]
count: smtbmc yices
wait: abc pdr
cover: smtbmc yices

[script]
count: read_slang -D PROOF_COUNT --top ost_hist_formal -f ost_hist.f
wait: read_slang -D PROOF_WAIT --top ost_hist_formal -f ost_hist.f
cover: read_slang -D PROOF_COVER --top ost_hist_formal -f ost_hist.f
prep -top ost_hist_formal

[files]
ost_hist.f
rtl/ost_pkg.sv ../../rtl/ost_pkg.sv
rtl/ost_tap_if.sv ../../rtl/ost_tap_if.sv
rtl/ost_hist_ctrl_if.sv ../../rtl/ost_hist_ctrl_if.sv
rtl/ost_hist_read_if.sv ../../rtl/ost_hist_read_if.sv
rtl/ost_hist_host_if.sv ../../rtl/ost_hist_host_if.sv
dv/formal/ram/ost_ram_1r1w.sv ram/ost_ram_1r1w.sv
rtl/ost_hist_pipe.sv ../../rtl/ost_hist_pipe.sv
rtl/ost_hist.sv ../../rtl/ost_hist.sv
dv/formal/ost_hist_pipe_formal_ports.svh ost_hist_pipe_formal_ports.svh
dv/formal/ost_hist_pipe_formal.sv ost_hist_pipe_formal.sv
dv/formal/ost_hist_formal_ports.svh ost_hist_formal_ports.svh
dv/formal/ost_hist_formal_env.svh ost_hist_formal_env.svh
dv/formal/ost_hist_formal.sv ost_hist_formal.sv
