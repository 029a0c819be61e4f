rtl/ost_pkg.sv
rtl/ost_word_if.sv
rtl/ost_tap_if.sv
rtl/ost_map_if.sv
rtl/ost_select_if.sv
rtl/ost_lane_read_if.sv
rtl/ost_ingress_ctrl_if.sv
rtl/ost_ingress.sv
rtl/ost_correct.sv
rtl/checkers/ost_ingress_checker.sv
rtl/checkers/ost_correct_checker.sv
dv/unit/correct/ost_correct_tb.sv
