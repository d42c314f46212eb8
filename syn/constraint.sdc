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
# The block's minimum input delay and the unit inputs launched from its pins
if {[info exists ::env(SDC_FILE)]} {
  set sdc_dir [file dirname $::env(SDC_FILE)]
} else {
  set sdc_dir [file dirname $::env(STA_SDC)]
}
source [file join $sdc_dir block_pins.tcl]

set block_input_max  600
set block_input_min  $::block_input_min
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
# Sub-unit budget
# =============================================================================
# A unit too large to lay out whole is laid out by its sub-modules, which keep
# the unit budget on their ports except where noted below
set units {tdbs_ingest tdbs_itfm tdbs_rfft tdbs_cube tdbs_dfft tdbs_cfar
           tdbs_dbf tdbs_ego tdbs_dbsm tdbs_grid tdbs_dma tdbs_ctl}
set sub_unit [expr {$design != "tdbs_top" && $design ni $units}]

# These inputs go into arithmetic before their first register. In the unit
# every one of them is driven straight from a flop, of the unit's own logic or
# of a neighbouring sub-unit, so outside the sub-unit the path holds only that
# flop's clock-to-output (about 110 ps at WC in the unit netlists) and the wire.
set register_inputs [dict create \
  tdbs_ego_sums        {i_ux i_uy} \
  tdbs_ego_prep        {i_log2_nd i_n_tx i_span i_vx10 i_vy10} \
  tdbs_ego_kinematics  {i_vx i_vy} \
  tdbs_dbsm_unwrap     {i_const} \
  tdbs_dbsm_asin_stage {i_x i_y i_e} \
  tdbs_rfft_stage      {i_re i_im} \
  tdbs_dfft_stage      {i_x}]

set register_clock_to_q 150
set register_input_max  [expr {round($clock_period * $wire_share) + $register_clock_to_q}]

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

# Unit inputs launched from pins of the whole block have no unit clock tree
# in front of them, so they keep the block's minimum input delay
set block_pin_ports [block_pin_ports $design]
if {[llength $block_pin_ports] > 0} {
  set_input_delay -min $block_input_min -clock core_clock $block_pin_ports
}

set register_ports {}
if {[dict exists $register_inputs $design]} {
  foreach name [dict get $register_inputs $design] {
    lappend register_ports {*}[get_ports $name]
  }
  set_input_delay -max $register_input_max -clock core_clock $register_ports
}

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

# A sub-unit path from an input straight to an output sits in the middle of a
# unit path, where the two port budgets together take more than the cycle. It
# stands where the wire stands in the unit budget, so it is held to the wire
# share inside the sub-unit. The port delays stay, so the limit adds them back.
if {$sub_unit} {
  set through_max   [expr {round($clock_period * $wire_share)}]
  set budget_inputs $data_inputs
  foreach port $register_ports {
    set budget_inputs [lsearch -all -inline -not -exact $budget_inputs $port]
  }
  set_max_delay [expr {$through_max + $input_max + $output_max}] \
    -from $budget_inputs -to [all_outputs]
  if {[llength $register_ports] > 0} {
    set_max_delay [expr {$through_max + $register_input_max + $output_max}] \
      -from $register_ports -to [all_outputs]
  }
}

# =============================================================================
# Port environment
# =============================================================================
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
