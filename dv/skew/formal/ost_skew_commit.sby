[tasks]
switch
complete
timeout

[options]
mode prove
switch: depth 14
timeout: depth 4

[engines]
switch: smtbmc yices
complete: abc pdr
timeout: smtbmc yices

[script]
switch: read_slang -D PROOF_SWITCH --top ost_skew_commit_formal -f ost_skew_commit.f
complete: read_slang -D PROOF_COMPLETE --top ost_skew_commit_formal -f ost_skew_commit.f
timeout: read_slang -D PROOF_TIMEOUT --top ost_skew_commit_formal -f ost_skew_commit.f
prep -top ost_skew_commit_formal

[files]
ost_skew_commit.f
rtl/skew/ost_skew_pkg.sv ../../../rtl/skew/ost_skew_pkg.sv
rtl/skew/ost_skew_coef_pkg.sv ../../../rtl/skew/ost_skew_coef_pkg.sv
rtl/skew/ost_skew_commit_if.sv ../../../rtl/skew/ost_skew_commit_if.sv
rtl/skew/ost_skew_word_if.sv ../../../rtl/skew/ost_skew_word_if.sv
rtl/skew/ost_skew_update_if.sv ../../../rtl/skew/ost_skew_update_if.sv
rtl/skew/ost_skew_host_if.sv ../../../rtl/skew/ost_skew_host_if.sv
rtl/skew/ost_skew_ctrl_if.sv ../../../rtl/skew/ost_skew_ctrl_if.sv
dv/skew/formal/cut/ost_skew_fir_filter.sv cut/ost_skew_fir_filter.sv
dv/skew/formal/cut/ost_skew_fir_slot.sv cut/ost_skew_fir_slot.sv
rtl/skew/ost_skew_fir_select.sv ../../../rtl/skew/ost_skew_fir_select.sv
rtl/skew/ost_skew_fir.sv ../../../rtl/skew/ost_skew_fir.sv
rtl/skew/ost_skew_params.sv ../../../rtl/skew/ost_skew_params.sv
dv/skew/formal/ost_skew_commit_formal.sv ost_skew_commit_formal.sv
