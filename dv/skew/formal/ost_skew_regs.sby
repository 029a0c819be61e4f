[tasks]
apb

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
apb: read_slang -D PROOF_APB --top ost_skew_regs_formal -f ost_skew_regs.f
prep -top ost_skew_regs_formal

[files]
ost_skew_regs.f
rtl/skew/ost_skew_pkg.sv ../../../rtl/skew/ost_skew_pkg.sv
rtl/skew/ost_skew_block_if.sv ../../../rtl/skew/ost_skew_block_if.sv
rtl/skew/ost_skew_host_if.sv ../../../rtl/skew/ost_skew_host_if.sv
rtl/skew/ost_skew_ctrl_if.sv ../../../rtl/skew/ost_skew_ctrl_if.sv
rtl/skew/ost_skew_regs.sv ../../../rtl/skew/ost_skew_regs.sv
dv/skew/formal/ost_skew_regs_formal.sv ost_skew_regs_formal.sv
