# Run from a folder that holds the unchanged tree as gold/ and the mutant tree as gate/. Both
# designs start from their state after one reset cycle, because the design is never used before
# reset. rst_n stays a free input, so reset in mid-operation is covered.

[gold]
read_slang --top ost_hist_flat gold/rtl/ost_pkg.sv gold/rtl/ost_tap_if.sv gold/rtl/ost_hist_ctrl_if.sv gold/rtl/ost_hist_read_if.sv gold/rtl/ost_hist_host_if.sv gold/rtl/ost_ram_1r1w.sv gold/rtl/ost_hist_pipe.sv gold/rtl/ost_hist.sv gold/dv/mutants/eqy/ost_hist_flat.sv gold/dv/mutants/eqy/macros_pins.sv
prep -top ost_hist_flat
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w ost_hist_flat

[gate]
read_slang --top ost_hist_flat gate/rtl/ost_pkg.sv gate/rtl/ost_tap_if.sv gate/rtl/ost_hist_ctrl_if.sv gate/rtl/ost_hist_read_if.sv gate/rtl/ost_hist_host_if.sv gate/rtl/ost_ram_1r1w.sv gate/rtl/ost_hist_pipe.sv gate/rtl/ost_hist.sv gold/dv/mutants/eqy/ost_hist_flat.sv gold/dv/mutants/eqy/macros_pins.sv
prep -top ost_hist_flat
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w ost_hist_flat

# the h3 stage and its accept are compared through what they drive
[match *]
gold-nomatch u_hist.overrange_h3
gold-nomatch u_hist.word_h3
gold-nomatch u_hist.accept
gold-nomatch u_hist.u_target.accept
gold-nomatch u_hist.u_reference.accept

# one partition for every bus rather than every bit
[collect *]
join *

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc yices
