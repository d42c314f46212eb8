# =============================================================================
# block_pins.tcl : unit inputs launched from pins of the whole block
# =============================================================================

# The block's minimum input delay, which these inputs keep
set ::block_input_min 60

# Every unit input that the top drives from a block pin with no flop between:
# the pins themselves, and the chirp start of tdbs_ctl, which the top makes
# from the ADC stream's valid, ready and start bit in one gate. make elab
# checks the list against the elaborated top (syn/block_pin_check.py). The
# reset pin reaches every design. The final report sources this file inside a
# procedure, so the settings are global.
set ::block_pin_inputs [dict create \
  tdbs_ingest {i_time_ns i_axis_tvalid i_axis_tdata i_axis_tuser} \
  tdbs_dma    {i_m_axi_awready i_m_axi_wready i_m_axi_bvalid i_m_axi_bid
               i_m_axi_bresp i_m_axi_arready i_m_axi_rvalid i_m_axi_rid
               i_m_axi_rdata i_m_axi_rresp i_m_axi_rlast} \
  tdbs_ctl    {i_s_axil_awvalid i_s_axil_awaddr i_s_axil_awprot
               i_s_axil_wvalid i_s_axil_wdata i_s_axil_wstrb i_s_axil_bready
               i_s_axil_arvalid i_s_axil_araddr i_s_axil_arprot
               i_s_axil_rready i_chirp_start}]

proc block_pin_ports {design} {
  set ports [get_ports -quiet i_rst_n]
  if {[dict exists $::block_pin_inputs $design]} {
    foreach name [dict get $::block_pin_inputs $design] {
      lappend ports {*}[get_ports $name]
    }
  }
  return $ports
}
