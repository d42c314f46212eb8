# =============================================================================
# constraint.sdc : 333 MHz clock and port delays for ASAP7
# =============================================================================

# ASAP7 units are picoseconds
set clock_period 3000
set input_max    600
set input_min    60
set output_max   600
set output_min   30

create_clock -name core_clock -period $clock_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]

# =============================================================================
# Port delays
# =============================================================================
set_input_delay  -max $input_max  -clock core_clock $data_inputs
set_input_delay  -min $input_min  -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# =============================================================================
# Port environment
# =============================================================================
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
