# Eyebright-PPR timing constraints, times in picoseconds
set clock_period 1667

# A unit without a clock port, such as eb_crc16_step, is timed from port to
# port against a virtual clock of the same period.
set clock_ports [get_ports -quiet clk]
if {[llength $clock_ports] > 0} {
  create_clock -name core_clock -period $clock_period $clock_ports
} else {
  create_clock -name core_clock -period $clock_period
}

# Jitter and margin count against setup. A hold check launches and captures
# on the same edge, where jitter cancels, so hold keeps a smaller margin for
# on-chip variation. With 50 ps there too, the fast corner needed a hold
# buffer on every register that reloads itself.
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 20 [get_clocks core_clock]

set data_inputs [delete_from_list [all_inputs] $clock_ports]

# Board-level budget: a third of the period on each side of the block
set_input_delay -max 550 -clock core_clock $data_inputs
set_input_delay -min 50 -clock core_clock $data_inputs
set_output_delay -max 550 -clock core_clock [all_outputs]
set_output_delay -min 50 -clock core_clock [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
