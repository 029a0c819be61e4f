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

# synthesis keeps no margin of its own, and a layout parts from its estimate by up to 3 percent,
# so 50 ps of setup uncertainty holds that margin back for the layout
set_clock_uncertainty -setup 50 [get_clocks {clk clk_ports}]

# inputs
# cal_ack is asynchronous but is timed like the rest, which the first flop of its synchronizer meets
# with room to spare. rst_n is timed like the data inputs, and the layout buffers its fan-out.
set inputs [get_ports {
  rst_n
  adc_code[*] adc_overrange[*] adc_valid acq_boundary
  paddr[*] psel penable pwrite pwdata[*] pstrb[*] pprot[*]
  cal_ack
}]
set_input_delay -clock clk_ports -max $input_max $inputs
set_input_delay -clock clk_ports -min $input_min $inputs

# outputs
set_output_delay -clock clk_ports -max $output_max [all_outputs]
set_output_delay -clock clk_ports -min $output_min [all_outputs]
