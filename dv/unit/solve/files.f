// top: ost_solve_tb
rtl/ost_pkg.sv
rtl/ost_solve_ctrl_if.sv
rtl/ost_hist_read_if.sv
rtl/ost_match_if.sv
rtl/ost_build_ctrl_if.sv
rtl/ost_table_build_if.sv
rtl/ost_ram_sp.sv
-f dv/macros/macros.f
rtl/ost_solve_fifo.sv
rtl/ost_solve_reader.sv
rtl/ost_solve_stream.sv
rtl/ost_solve_limits.sv
rtl/ost_divider.sv
rtl/ost_cosine_rom.sv
rtl/ost_solve_sine.sv
rtl/ost_solve_match.sv
rtl/ost_solve.sv
rtl/ost_build_entry.sv
rtl/ost_build_curve.sv
rtl/ost_build_walk.sv
rtl/ost_build.sv
rtl/checkers/ost_solve_checker.sv
rtl/checkers/ost_build_checker.sv
+incdir+dv/unit/solve
dv/unit/solve/ost_solve_tb.sv
