# ============================================================================
# constraints.sdc : clock and port timing for every block
# ============================================================================
# ASAP7 libraries are in picoseconds.

set clock_period      2083
set setup_uncertainty 25
set hold_uncertainty  5
set input_delay_max   417
set input_delay_min   20
set output_delay_max  417
set output_delay_min  -20

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks clk]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# Every port is launched and captured by flops of the same clock outside the
# block, so each gets a fifth of the period and a small hold margin.
set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
