# =============================================================================
# constraint.sdc : 333 MHz clock and port budgets for ASAP7
# =============================================================================

# ASAP7 units are picoseconds
set clock_period 3000

if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
} else {
  set design [current_design]
}

create_clock -name core_clock -period $clock_period [get_ports i_clk]

set data_inputs [all_inputs -no_clocks]

# =============================================================================
# Whole-block budget
# =============================================================================
set block_input_max  600
set block_input_min  60
set block_output_max 600
set block_output_min 30

# =============================================================================
# Unit budget
# =============================================================================
# A unit-to-unit path is split 40 % to the driving unit, 20 % to the wire and
# 40 % to the receiving unit, so each side of the unit sees 60 % of the cycle
# spent outside it
set unit_share 0.4
set wire_share 0.2
set unit_max   [expr {round($clock_period * ($unit_share + $wire_share))}]

# A unit input is launched by a flop of the driving unit, behind that unit's
# own clock tree, while the receiving flop is timed with its propagated tree.
# The minimum input delay therefore counts the driving tree's insertion (about
# 170 ps at BC, the smallest corner, in the tdbs_ingest layout) and its
# clock-to-output (DFFHQNx1 at BC), less the skew allowed between the trees
# of two units. Without the insertion the hold repair pads every short input
# path with about 170 ps of buffers.
set unit_insertion      170
set unit_clock_to_q     35
set unit_skew           40
set unit_input_min      [expr {$unit_insertion + $unit_clock_to_q - $unit_skew}]
set unit_output_min     30

# =============================================================================
# Port delays
# =============================================================================
if {$design == "tdbs_top"} {
  set input_max  $block_input_max
  set input_min  $block_input_min
  set output_max $block_output_max
  set output_min $block_output_min
} else {
  set input_max  $unit_max
  set input_min  $unit_input_min
  set output_max $unit_max
  set output_min $unit_output_min
}

set_input_delay  -max $input_max  -clock core_clock $data_inputs
set_input_delay  -min $input_min  -clock core_clock $data_inputs
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# =============================================================================
# Timing exceptions
# =============================================================================
# In reset the AXI ready outputs of tdbs_dma and tdbs_ctl are forced low
# straight from i_rst_n. Both ends are pins of the whole block, so the path is
# held to the whole-block budget, which two unit budgets in one cycle cannot
# meet. The unit port delays stay on these ports, so the limit adds them back.
set reset_outputs [dict create \
  tdbs_dma {o_m_axi_bready o_m_axi_rready} \
  tdbs_ctl {o_s_axil_awready o_s_axil_wready o_s_axil_arready}]

if {[dict exists $reset_outputs $design]} {
  set reset_limit [expr {$clock_period - $block_input_max - $block_output_max + $input_max + $output_max}]
  set_max_delay $reset_limit -from [get_ports i_rst_n] \
    -to [get_ports [dict get $reset_outputs $design]]
}

# =============================================================================
# Port environment
# =============================================================================
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
