# one clock at the sub-ADC rate, 575 MHz; times in ps
set clock_period 1739
set input_max [expr {0.25 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.25 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

# Port delays count from a virtual clock of the same period. The layout gives it the latency of its
# own clock tree, as if the registers beyond the ports sat on a tree like this one.
create_clock -name clk_ports -period $clock_period

# synthesis keeps no margin of its own, so 50 ps of setup uncertainty holds one back for the layout
set_clock_uncertainty -setup 50 [get_clocks {clk clk_ports}]

# inputs, rst_n timed like the data inputs
set inputs [get_ports {
  rst_n
  s_axis_tdata[*] s_axis_tuser[*] s_axis_tvalid acq_boundary
  paddr[*] psel penable pwrite pwdata[*] pstrb[*] pprot[*]
}]
set_input_delay -clock clk_ports -max $input_max $inputs
set_input_delay -clock clk_ports -min $input_min $inputs

# outputs
set_output_delay -clock clk_ports -max $output_max [all_outputs]
set_output_delay -clock clk_ports -min $output_min [all_outputs]
