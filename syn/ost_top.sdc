# one clock at the sub-ADC rate, 575 MHz; times in ps
set clock_period 1739
set input_max [expr {0.25 * $clock_period}]
set input_min [expr {0.05 * $clock_period}]
set output_max [expr {0.25 * $clock_period}]
set output_min [expr {0.05 * $clock_period}]

create_clock -name clk -period $clock_period [get_ports clk]

# synthesis keeps no margin of its own, and a layout parts from its estimate by up to 3 percent,
# so 50 ps of setup uncertainty holds that margin back for the layout
set_clock_uncertainty -setup 50 [get_clocks clk]

# data inputs
# rst_n is left untimed before placement because it is unbuffered. cal_ack is asynchronous but is timed
# like the rest, which the first flop of its synchronizer meets with room to spare.
set data_inputs [get_ports {
  adc_code[*] adc_overrange[*] adc_valid acq_boundary
  paddr[*] psel penable pwrite pwdata[*] pstrb[*] pprot[*]
  cal_ack
}]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs

# outputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
