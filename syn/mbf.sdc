# ============================================================================
# mbf.sdc : timing constraints of mbf_top and its units
# ============================================================================

set clock_period   15.625
set clock_margin    0.3
set input_max       5.0
set input_min       0.5
set output_max      5.0
set output_min      0.5

create_clock -name clk -period $clock_period [get_ports i_clk]
set_clock_uncertainty $clock_margin [get_clocks clk]

# ----------------------------------------------------------------------------
# Ports
# ----------------------------------------------------------------------------
# Every input but the clock is data, the reset included, so the same file
# constrains the top and each unit synthesized alone
set_input_delay  -clock clk -max $input_max  [all_inputs -no_clocks]
set_input_delay  -clock clk -min $input_min  [all_inputs -no_clocks]
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
