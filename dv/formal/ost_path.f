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
dv/formal/ram/ost_ram_sp.sv
rtl/ost_ingress.sv
rtl/ost_correct.sv
rtl/ost_table_bank.sv
rtl/ost_tables_spare.sv
rtl/ost_tables.sv
dv/formal/ost_path_formal.sv
