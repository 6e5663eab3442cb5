# ---------------------------------------------------------------------------
# wgx_dsa.sdc  Clock and port timing of wgx_dsa
# ---------------------------------------------------------------------------

# ASAP7 libraries count time in picoseconds
set clock_period 2083
set input_max    625
set input_min    50
set output_max   625
set output_min   -50

create_clock -name i_clk -period $clock_period [get_ports i_clk]

# The port budgets are counted from the clock edge at the registers of the
# neighbouring logic, which hangs on the same clock tree as the registers of
# this block. They are timed against a virtual clock, whose latency the
# layout sets to the insertion delay of the tree once the tree is built.
# Before that both clocks are ideal with no latency.
create_clock -name i_clk_ports -period $clock_period

# Hold takes a smaller uncertainty than setup. After the clock tree the
# propagated clocks carry the skew, and jitter of one edge does not act on a
# hold check, which launches and captures on the same edge.
set_clock_uncertainty -setup 60 [get_clocks {i_clk i_clk_ports}]
set_clock_uncertainty -hold  20 [get_clocks {i_clk i_clk_ports}]

# Ports
# i_rst_n is a synchronous reset, so it only reaches data pins and is timed
# like any other input.
set data_inputs [all_inputs -no_clocks]

set_input_delay -clock i_clk_ports -max $input_max $data_inputs
set_input_delay -clock i_clk_ports -min $input_min $data_inputs
set_output_delay -clock i_clk_ports -max $output_max [all_outputs]
set_output_delay -clock i_clk_ports -min $output_min [all_outputs]
