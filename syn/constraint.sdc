# CLOCK
set clk_name clk
set clk_period 1876
create_clock -name $clk_name -period $clk_period [get_ports clk]

# PORT BUDGETS
# The mesh station, the AXI interconnect and the APB bridge launch from and
# capture into flops on the same clock. Each side of a port gets 30% of the
# period (560 ps), which covers a neighbour's clock-to-output at the slow
# corner (about 90 ps) and the route between the blocks, and leaves 1,316 ps
# for the slice's first or last stage.
#
# The earliest input arrives 35 ps after the edge, a neighbour flop's
# clock-to-output at the fast corner with no logic after it. The minimum
# output delay of -10 ps stands for the hold time of a neighbour's capture
# flop at the fast corner (under 7 ps), with no credit taken for the route.
set input_max 560
set input_min 35
set output_max 560
set output_min -10

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock $clk_name -max $input_max $data_inputs
set_input_delay -clock $clk_name -min $input_min $data_inputs
set_output_delay -clock $clk_name -max $output_max [all_outputs]
set_output_delay -clock $clk_name -min $output_min [all_outputs]

# rst_n carries the same budgets as the other inputs and is timed after
# placement, when the reset tree is buffered. Before that the synthesis
# report and the early layout stages turn recovery and removal checks off,
# so the reset reaches only data pins there.

# PORT ELECTRICAL
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]
