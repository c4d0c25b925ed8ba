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
# sta.tcl cuts its paths into registers and macros, because its buffer tree
# is only built at placement.
set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_max  -clock $clk_name $data_inputs
set_input_delay  -min $input_min  -clock $clk_name $data_inputs
set_output_delay -max $output_max -clock $clk_name [all_outputs]
set_output_delay -min $output_min -clock $clk_name [all_outputs]

# rst_n gates s_axis_tready, m_axis_tvalid and pready, so that no port
# completes a transfer in any cycle of reset (interface section 9). These
# three are the only paths from an input port to an output port without a
# register, and make sta fails on any other. They are a timing exception
# only to that rule, not to timing: the block's reset comes from a reset
# synchronizer flop of the system, clocked by this clock, and the ports are
# taken by flops of the system on the same clock, so each path is a
# single-cycle path from that flop to those flops. The maximum delay below
# states that bound for the three paths: one clock period, which includes
# the input budget of rst_n and the output budget of the port (OpenSTA
# counts both in a delay between ports), so 4.16 ns remain for the reset
# net and the gate. syn/sta.tcl cuts only the paths of rst_n into
# registers and macros before placement, so it times these three with this
# bound. A unit laid out alone has only those of the three that it owns.
set reset_gated_ports [get_ports -quiet {s_axis_tready m_axis_tvalid pready}]
if {[llength $reset_gated_ports] > 0} {
  set_max_delay $clk_period -from [get_ports rst_n] -to $reset_gated_ports
}
