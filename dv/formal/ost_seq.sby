[tasks]
handshake
progress
order
commands
cover
cover_commands

[options]
mode prove
cover: mode cover
cover: depth 40
cover_commands: mode cover
cover_commands: depth 24

[engines]
handshake: abc pdr
progress: abc pdr
order: abc pdr
commands: abc pdr
cover: smtbmc yices
cover_commands: smtbmc yices

[script]
handshake: read_slang -D PROOF_HANDSHAKE --top ost_seq_formal -f ost_seq.f
progress: read_slang -D PROOF_PROGRESS --top ost_seq_formal -f ost_seq.f
order: read_slang -D PROOF_ORDER --top ost_seq_formal -f ost_seq.f
commands: read_slang -D PROOF_COMMANDS --top ost_seq_formal -f ost_seq.f
cover: read_slang -D PROOF_COVER --top ost_seq_formal -f ost_seq.f
cover_commands: read_slang -D COVER_COMMANDS --top ost_seq_formal -f ost_seq.f
prep -top ost_seq_formal

[files]
ost_seq.f
rtl/ost_pkg.sv ../../rtl/ost_pkg.sv
rtl/ost_map_if.sv ../../rtl/ost_map_if.sv
rtl/ost_table_ctrl_if.sv ../../rtl/ost_table_ctrl_if.sv
rtl/ost_hist_ctrl_if.sv ../../rtl/ost_hist_ctrl_if.sv
rtl/ost_solve_ctrl_if.sv ../../rtl/ost_solve_ctrl_if.sv
rtl/ost_build_ctrl_if.sv ../../rtl/ost_build_ctrl_if.sv
rtl/ost_ingress_ctrl_if.sv ../../rtl/ost_ingress_ctrl_if.sv
rtl/ost_table_host_if.sv ../../rtl/ost_table_host_if.sv
rtl/ost_hist_host_if.sv ../../rtl/ost_hist_host_if.sv
rtl/ost_seq.sv ../../rtl/ost_seq.sv
rtl/ost_regs.sv ../../rtl/ost_regs.sv
dv/formal/ost_seq_units_ports.svh ost_seq_units_ports.svh
dv/formal/ost_seq_units_env.svh ost_seq_units_env.svh
dv/formal/ost_seq_formal.sv ost_seq_formal.sv
