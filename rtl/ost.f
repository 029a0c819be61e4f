// package and interfaces
rtl/ost_pkg.sv
rtl/ost_word_if.sv
rtl/ost_tap_if.sv
rtl/ost_map_if.sv
rtl/ost_select_if.sv
rtl/ost_lane_read_if.sv
rtl/ost_table_host_if.sv
rtl/ost_table_build_if.sv
rtl/ost_table_ctrl_if.sv
rtl/ost_ingress_ctrl_if.sv
rtl/ost_hist_ctrl_if.sv
rtl/ost_hist_read_if.sv
rtl/ost_hist_host_if.sv
rtl/ost_solve_ctrl_if.sv
rtl/ost_match_if.sv
rtl/ost_build_ctrl_if.sv

// wrappers
rtl/ost_sync.sv
rtl/ost_ram_sp.sv
rtl/ost_ram_1r1w.sv

// correction path
rtl/ost_ingress.sv
rtl/ost_correct.sv

// tables
rtl/ost_table_bank.sv
rtl/ost_tables_spare.sv
rtl/ost_tables.sv

// histograms
rtl/ost_hist_pipe.sv
rtl/ost_hist.sv

// solver and build
rtl/ost_solve_fifo.sv
rtl/ost_solve_reader.sv
rtl/ost_solve_stream.sv
rtl/ost_solve_limits.sv
rtl/ost_divider.sv
rtl/ost_cosine_rom.sv
rtl/ost_solve_match.sv
rtl/ost_solve_sine.sv
rtl/ost_solve.sv
rtl/ost_build_entry.sv
rtl/ost_build_curve.sv
rtl/ost_build_walk.sv
rtl/ost_build.sv

// control
rtl/ost_seq.sv
rtl/ost_regs.sv

rtl/ost_top.sv
