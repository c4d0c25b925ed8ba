# =============================================================================
# constraint.sdc  Clock and port timing for cq_top
# =============================================================================

set clk_name   core_clock
set clk_port   clk
set clk_period 10.4

# Port budgets in ns
set input_max  3.12
set input_min  0.52
set output_max 3.12
set output_min 0.0

create_clock -name $clk_name -period $clk_period [get_ports $clk_port]

# rst_n keeps the data input budget here. Timing before placement in
# sta.tcl cuts it, because its buffer tree is only built at placement.
set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock $clk_name $data_inputs
set_input_delay  -min $input_min  -clock $clk_name $data_inputs
set_output_delay -max $output_max -clock $clk_name [all_outputs]
set_output_delay -min $output_min -clock $clk_name [all_outputs]
