[tasks]
lag
sum
parity
sens
clip

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
lag: read_slang -D PROOF_LAG --top ost_skew_acc_formal -f ost_skew_acc.f
sum: read_slang -D PROOF_SUM --top ost_skew_acc_formal -f ost_skew_acc.f
parity: read_slang -D PROOF_PARITY --top ost_skew_acc_formal -f ost_skew_acc.f
sens: read_slang -D PROOF_SENS --top ost_skew_acc_formal -f ost_skew_acc.f
clip: read_slang -D PROOF_CLIP --top ost_skew_acc_formal -f ost_skew_acc.f
prep -top ost_skew_acc_formal

[files]
ost_skew_acc.f
rtl/skew/ost_skew_pkg.sv ../../../rtl/skew/ost_skew_pkg.sv
rtl/skew/ost_skew_stats_acc.sv ../../../rtl/skew/ost_skew_stats_acc.sv
dv/skew/formal/ost_skew_acc_formal.sv ost_skew_acc_formal.sv
