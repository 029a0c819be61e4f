[tasks]
words
bounds

[options]
mode prove
words: depth 10
bounds: depth 6

[engines]
smtbmc yices

[script]
words: read_slang -D PROOF_WORDS --top ost_skew_stats_formal -f ost_skew_stats.f
bounds: read_slang -D PROOF_BOUNDS --top ost_skew_stats_formal -f ost_skew_stats.f
prep -top ost_skew_stats_formal

[files]
ost_skew_stats.f
rtl/skew/ost_skew_pkg.sv ../../../rtl/skew/ost_skew_pkg.sv
rtl/skew/ost_skew_commit_if.sv ../../../rtl/skew/ost_skew_commit_if.sv
rtl/skew/ost_skew_word_if.sv ../../../rtl/skew/ost_skew_word_if.sv
rtl/skew/ost_skew_block_if.sv ../../../rtl/skew/ost_skew_block_if.sv
rtl/skew/ost_skew_ctrl_if.sv ../../../rtl/skew/ost_skew_ctrl_if.sv
rtl/skew/ost_skew_stats_acc.sv ../../../rtl/skew/ost_skew_stats_acc.sv
rtl/skew/ost_skew_stats.sv ../../../rtl/skew/ost_skew_stats.sv
dv/skew/formal/ost_skew_stats_formal.sv ost_skew_stats_formal.sv
