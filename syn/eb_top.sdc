# Eyebright-PPR timing constraints, times in picoseconds
set clock_period 1667
create_clock -name core_clock -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

# Board-level budget: a third of the period on each side of the block
set_input_delay -max 550 -clock core_clock $data_inputs
set_input_delay -min 50 -clock core_clock $data_inputs
set_output_delay -max 550 -clock core_clock [all_outputs]
set_output_delay -min 50 -clock core_clock [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
