# Levee-TDOA timing constraints

# Times are in ps and loads in fF, the units of the ASAP7 cell libraries.

# Clock
set clk_period 2222
create_clock -name clk -period $clk_period -waveform [list 0 [expr {$clk_period / 2.0}]] [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]
set_clock_transition 20 [get_clocks clk]

# Port groups
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Input budget
# Every input, rst_n included, leaves a register of the surrounding chip in
# the same clock, so the block gets what that register and the wires leave.
set input_max [expr {0.30 * $clk_period}]
set input_min 40
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Output budget
# A negative minimum output delay stands for the hold time of the receiving
# register.
set output_max [expr {0.30 * $clk_period}]
set output_min -20
set_output_delay -clock clk -max $output_max $data_outputs
set_output_delay -clock clk -min $output_min $data_outputs
set_load 4 $data_outputs
