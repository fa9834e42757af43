# Timing constraints of gna_top, in picoseconds
#
# The same file serves each unit synthesized alone. Its port delays then stand
# for the neighbouring units.

set clock_period 2222
create_clock -name core_clock -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks core_clock]

# Port delays, minimum and maximum on every port but the clock
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock core_clock -max [expr {0.35 * $clock_period}] $data_inputs
set_input_delay -clock core_clock -min 40 $data_inputs
set_output_delay -clock core_clock -max [expr {0.35 * $clock_period}] [all_outputs]
set_output_delay -clock core_clock -min 0 [all_outputs]

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

