// =============================================================================
// tdbs_tb_top.vlt : signals the top-level testbench reaches through VPI
// =============================================================================
`verilator_config

// Wrapper ports and counters, and the design's AXI4 master ports ahead of the
// stall gates. Nothing else is public, so Verilator keeps its optimisations.
public_flat_rw -module "tdbs_tb_top" -var "*"
public_flat_rw -module "tdbs_top" -var "o_m_axi_*"
public_flat_rw -module "tdbs_top" -var "i_m_axi_*"
