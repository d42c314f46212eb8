# =============================================================================
# hold_buffers.tcl : larger hold-buffer allowance for timing repair
# =============================================================================

# The AXI4 ready and response pins of the block reach thousands of flops of
# tdbs_dma, and the block's 60 ps minimum input delay leaves each such path
# up to 290 ps short of hold at BC behind the unit's clock tree. Repairing
# them takes more buffers than the resizer's default share of the design.
if {[info procs orfs_repair_timing_helper] == ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper {*}$args -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)
  }
}
