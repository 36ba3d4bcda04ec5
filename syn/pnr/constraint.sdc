# Sylvite-LSR layout constraints, ASAP7 (ps)

set clk_name core_clk
set clk_period 2222
set input_max [expr {0.25 * $clk_period}]
set input_min [expr {0.05 * $clk_period}]
set output_max [expr {0.30 * $clk_period}]
set output_min [expr {0.05 * $clk_period}]

create_clock -name $clk_name -period $clk_period [get_ports i_clk]

# drive and load every port but the clock
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 2.0 [all_outputs]

# external budgets, latest and earliest apart
set_input_delay -max $input_max -clock $clk_name $inputs
set_input_delay -min $input_min -clock $clk_name $inputs
set_output_delay -max $output_max -clock $clk_name [all_outputs]
set_output_delay -min $output_min -clock $clk_name [all_outputs]

# The reset is timed like any other input, as in the synthesis SDC.
