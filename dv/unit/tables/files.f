rtl/ost_pkg.sv
rtl/ost_map_if.sv
rtl/ost_select_if.sv
rtl/ost_lane_read_if.sv
rtl/ost_table_host_if.sv
rtl/ost_table_build_if.sv
rtl/ost_table_ctrl_if.sv
rtl/ost_ram_sp.sv
rtl/ost_table_bank.sv
rtl/ost_tables_spare.sv
rtl/ost_tables.sv
rtl/checkers/ost_tables_checker.sv
-f dv/macros/macros.f
dv/unit/tables/tb_ost_tables.sv
