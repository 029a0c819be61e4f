[tasks]
guard
taps
clear_read
cover

[options]
mode prove
guard: depth 4
taps: depth 4
cover: mode cover
cover: depth 80

[engines]
guard: abc pdr
taps: smtbmc yices
clear_read: abc pdr
cover: smtbmc yices

[script]
guard: read_slang -D PROOF_GUARD -D GUARD_HELPERS --top ost_feed_formal -f ost_feed.f
taps: read_slang -D PROOF_TAPS --top ost_feed_formal -f ost_feed.f
clear_read: read_slang -G CODE_W=4 -D PROOF_CLEAR_READ --top ost_feed_formal -f ost_feed.f
cover: read_slang -G CODE_W=4 -D PROOF_COVER --top ost_feed_formal -f ost_feed.f
prep -top ost_feed_formal

[files]
ost_feed.f
rtl/ost_pkg.sv ../../rtl/ost_pkg.sv
rtl/ost_word_if.sv ../../rtl/ost_word_if.sv
rtl/ost_tap_if.sv ../../rtl/ost_tap_if.sv
rtl/ost_select_if.sv ../../rtl/ost_select_if.sv
rtl/ost_map_if.sv ../../rtl/ost_map_if.sv
rtl/ost_ingress_ctrl_if.sv ../../rtl/ost_ingress_ctrl_if.sv
rtl/ost_hist_ctrl_if.sv ../../rtl/ost_hist_ctrl_if.sv
rtl/ost_hist_read_if.sv ../../rtl/ost_hist_read_if.sv
rtl/ost_hist_host_if.sv ../../rtl/ost_hist_host_if.sv
rtl/ost_table_ctrl_if.sv ../../rtl/ost_table_ctrl_if.sv
rtl/ost_solve_ctrl_if.sv ../../rtl/ost_solve_ctrl_if.sv
rtl/ost_build_ctrl_if.sv ../../rtl/ost_build_ctrl_if.sv
dv/formal/ram/ost_ram_1r1w.sv ram/ost_ram_1r1w.sv
rtl/ost_sync.sv ../../rtl/ost_sync.sv
rtl/ost_ingress.sv ../../rtl/ost_ingress.sv
rtl/ost_hist_pipe.sv ../../rtl/ost_hist_pipe.sv
rtl/ost_hist.sv ../../rtl/ost_hist.sv
rtl/ost_seq.sv ../../rtl/ost_seq.sv
dv/formal/ost_seq_units_ports.svh ost_seq_units_ports.svh
dv/formal/ost_seq_units_env.svh ost_seq_units_env.svh
dv/formal/ost_feed_formal.sv ost_feed_formal.sv
