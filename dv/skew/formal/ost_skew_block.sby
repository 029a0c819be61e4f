[tasks]
overlap
latency

[options]
mode prove
overlap: depth 4
latency: depth 4

[engines]
overlap: smtbmc yices
latency: smtbmc yices

[script]
overlap: read_slang -D PROOF_OVERLAP --top ost_skew_block_formal -f ost_skew_block.f
latency: read_slang -D PROOF_LATENCY --top ost_skew_block_formal -f ost_skew_block.f
prep -top ost_skew_block_formal

[files]
ost_skew_block.f
rtl/skew/ost_skew_pkg.sv ../../../rtl/skew/ost_skew_pkg.sv
rtl/skew/ost_skew_coef_pkg.sv ../../../rtl/skew/ost_skew_coef_pkg.sv
rtl/skew/ost_skew_commit_if.sv ../../../rtl/skew/ost_skew_commit_if.sv
rtl/skew/ost_skew_word_if.sv ../../../rtl/skew/ost_skew_word_if.sv
rtl/skew/ost_skew_block_if.sv ../../../rtl/skew/ost_skew_block_if.sv
rtl/skew/ost_skew_update_if.sv ../../../rtl/skew/ost_skew_update_if.sv
rtl/skew/ost_skew_host_if.sv ../../../rtl/skew/ost_skew_host_if.sv
rtl/skew/ost_skew_ctrl_if.sv ../../../rtl/skew/ost_skew_ctrl_if.sv
dv/skew/formal/cut/ost_skew_fir_filter.sv cut/ost_skew_fir_filter.sv
dv/skew/formal/cut/ost_skew_fir_slot.sv cut/ost_skew_fir_slot.sv
rtl/skew/ost_skew_fir_select.sv ../../../rtl/skew/ost_skew_fir_select.sv
rtl/skew/ost_skew_fir.sv ../../../rtl/skew/ost_skew_fir.sv
rtl/skew/ost_skew_stats_acc.sv ../../../rtl/skew/ost_skew_stats_acc.sv
rtl/skew/ost_skew_stats.sv ../../../rtl/skew/ost_skew_stats.sv
dv/skew/formal/cut/ost_skew_update_engine.sv cut/ost_skew_update_engine.sv
rtl/skew/ost_skew_update.sv ../../../rtl/skew/ost_skew_update.sv
rtl/skew/ost_skew_params.sv ../../../rtl/skew/ost_skew_params.sv
dv/skew/formal/ost_skew_block_formal.sv ost_skew_block_formal.sv
