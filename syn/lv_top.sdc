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

# Memory macro derates
# The macro models are characterized at 0.7 V and 25 C only, and are read
# unchanged at both corners. Their arcs are scaled by the widest spread of the
# platform's RVT flops, buffers and inverters between that condition and the
# corners, rounded outward (macro_derate.py prints the ratios). The
# clock-to-output delay takes 1.65 late and 0.50 early, the setup check 1.70
# and the hold check 2.00. The hold check is raised because flop hold times
# grow at the slow corner. A derate cannot be given per corner, so both
# directions apply at both corners, which is conservative.
set memory_macros [get_lib_cells {fakeram7_2048x39/fakeram7_2048x39 fakeram7_64x256/fakeram7_64x256
  fakeregfile_128x64/fakeregfile_128x64}]
set_timing_derate -late -cell_delay 1.65 $memory_macros
set_timing_derate -early -cell_delay 0.50 $memory_macros
set_timing_derate -late -cell_check 1.70 $memory_macros
set_timing_derate -early -cell_check 2.00 $memory_macros
