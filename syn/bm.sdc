# Blida-MEE timing constraints (ASAP7, times in ps)

set clock_period 2780
set input_delay_max [expr {0.25 * $clock_period}]
set input_delay_min 50
set output_delay_max [expr {0.25 * $clock_period}]
set output_delay_min 0

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# Port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_i -max $input_delay_max $data_inputs
set_input_delay -clock clk_i -min $input_delay_min $data_inputs
set_output_delay -clock clk_i -max $output_delay_max [all_outputs]
set_output_delay -clock clk_i -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The reset net has no buffer tree until placement, so only data pins are timed before it.
# Set BM_TIME_RESET=1 for timing runs on a placed design.
if {![info exists ::env(BM_TIME_RESET)] || $::env(BM_TIME_RESET) != 1} {
  set_false_path -from [get_ports rst_ni]
}
