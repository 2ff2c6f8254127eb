# Blida-MEE timing constraints (ASAP7, times in ps)

# 360 MHz is 2,777.8 ps, rounded down
set clock_period 2777
set input_delay_max [expr {0.25 * $clock_period}]
set input_delay_min 50
set output_delay_max [expr {0.25 * $clock_period}]
set output_delay_min 0

# About the middle of the clock trees' insertion delay, which runs from some 50 ps (fast corner,
# ungated registers) to 250 ps (slow corner, behind a clock gate)
set tree_latency 150

create_clock -name clk_i -period $clock_period [get_ports clk_i]

# The registers on the other side of a port sit behind the same clock tree. Port delays are
# therefore taken against a virtual clock with the tree's latency as its source latency, because
# against the bare clock a unit laid out alone sees its inputs launched before its own tree and
# fills every input with hold buffers.
create_clock -name clk_io -period $clock_period
set_clock_latency -source $tree_latency [get_clocks clk_io]

# Until the tree is built, the unit's own registers get the same latency as an ideal network
# latency, so synthesis does not charge port paths with a tree that only one side has. Once the
# clock is propagated after tree synthesis, the real insertion delay replaces it.
set_clock_latency $tree_latency [get_clocks clk_i]

# Port delays
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_io -max $input_delay_max $data_inputs
set_input_delay -clock clk_io -min $input_delay_min $data_inputs
set_output_delay -clock clk_io -max $output_delay_max [all_outputs]
set_output_delay -clock clk_io -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Unit reset
#
# Every unit's rst_ni comes straight from the output register of the reset synchronizer in
# bm_top_glue, with no logic on the way. Its budget is therefore that register's clock-to-output
# plus the top-level wire to the unit, not the generic quarter period. The glue's layout times
# the first part on its rst_no port, and the wire allowance covers a buffered route across the
# whole die, which no layout of a single unit sees.
set reset_sync_clk_to_out 150
set reset_top_wire 350
set reset_input_delay_max [expr {$reset_sync_clk_to_out + $reset_top_wire}]

if {[llength [get_ports -quiet rst_no]] > 0} {
  # The glue's rst_ni is the chip's reset pin, which the synchronizer takes asynchronously
  set_false_path -from [get_ports rst_ni]
  set_output_delay -clock clk_io -max [expr {$clock_period - $reset_sync_clk_to_out}] \
    [get_ports rst_no]
} else {
  set_input_delay -clock clk_io -max $reset_input_delay_max [get_ports rst_ni]
}

# The reset net has no buffer tree until placement, so only data pins are timed before it.
# Set BM_TIME_RESET=1 for timing runs on a placed design.
if {![info exists ::env(BM_TIME_RESET)] || $::env(BM_TIME_RESET) != 1} {
  set_false_path -from [get_ports rst_ni]
}
