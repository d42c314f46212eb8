# =============================================================================
# unit.sdc : 333 MHz clock and unit-to-unit budget for ASAP7
# =============================================================================

# ASAP7 units are picoseconds
set clock_period 3000

# A unit-to-unit path is split 40 % to the driving unit, 20 % to the wire and
# 40 % to the receiving unit, so each side of the unit sees 60 % of the cycle
# spent outside it
set unit_share   0.4
set wire_share   0.2
set port_max     [expr {round($clock_period * ($unit_share + $wire_share))}]
set port_min     30

create_clock -name core_clock -period $clock_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]

# =============================================================================
# Port delays
# =============================================================================
set_input_delay  -max $port_max -clock core_clock $data_inputs
set_input_delay  -min $port_min -clock core_clock $data_inputs
set_output_delay -max $port_max -clock core_clock [all_outputs]
set_output_delay -min $port_min -clock core_clock [all_outputs]

# =============================================================================
# Port environment
# =============================================================================
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
