# Sinope-RX timing constraints

set clk_period 13.021
set input_max [expr {0.30 * $clk_period}]
set input_min 0.40
set output_max [expr {0.30 * $clk_period}]
set output_min -0.10

# Define the clock on the clock port and on unit-level gated clock inputs
set clock_ports [get_ports -quiet {clk clk_* *_gclk}]
create_clock -name clk -period $clk_period $clock_ports

# Keep a margin for the PLL clock. Setup keeps 0.25 ns, about 0.15 ns of peak
# period jitter of an on-die PLL at 76.8 MHz and 0.10 ns of skew and on-chip
# variation that the corner libraries do not hold. Hold keeps the 0.10 ns of
# skew and variation alone, because jitter moves the launch and capture edges
# of a hold check together.
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]

# Bound every port
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.010 [all_outputs]

# Check only data pins while the reset net is unbuffered. The flow rewrites
# this file after synthesis without the setting, so placed stages check
# recovery and removal again.
set ::sta_recovery_removal_checks_enabled 0
