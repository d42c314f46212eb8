// =============================================================================
// tdbs_dma.sv : AXI4 master, writers and descriptor ring
// =============================================================================

module tdbs_dma
  import tdbs_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_soft_reset,
    input  logic [23:0]           i_fatal_timeout,
    output logic                  o_m_axi_awvalid,
    input  logic                  i_m_axi_awready,
    output logic [AXI_ID_W-1:0]   o_m_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [AXI_LEN_W-1:0]  o_m_axi_awlen,
    output logic [2:0]            o_m_axi_awsize,
    output logic [1:0]            o_m_axi_awburst,
    output logic [3:0]            o_m_axi_awcache,
    output logic [2:0]            o_m_axi_awprot,
    output logic                  o_m_axi_awlock,
    output logic                  o_m_axi_wvalid,
    input  logic                  i_m_axi_wready,
    output logic [AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic                  o_m_axi_wlast,
    input  logic                  i_m_axi_bvalid,
    output logic                  o_m_axi_bready,
    input  logic [AXI_ID_W-1:0]   i_m_axi_bid,
    input  logic [1:0]            i_m_axi_bresp,
    output logic                  o_m_axi_arvalid,
    input  logic                  i_m_axi_arready,
    output logic [AXI_ID_W-1:0]   o_m_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_m_axi_araddr,
    output logic [AXI_LEN_W-1:0]  o_m_axi_arlen,
    output logic [2:0]            o_m_axi_arsize,
    output logic [1:0]            o_m_axi_arburst,
    output logic [3:0]            o_m_axi_arcache,
    output logic [2:0]            o_m_axi_arprot,
    output logic                  o_m_axi_arlock,
    input  logic                  i_m_axi_rvalid,
    output logic                  o_m_axi_rready,
    input  logic [AXI_ID_W-1:0]   i_m_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_m_axi_rdata,
    input  logic [1:0]            i_m_axi_rresp,
    input  logic                  i_m_axi_rlast,
    input  logic                  i_cube_aw_valid,
    output logic                  o_cube_aw_ready,
    input  dma_aw_t               i_cube_aw,
    input  logic                  i_cube_w_valid,
    output logic                  o_cube_w_ready,
    input  dma_w_t                i_cube_w,
    output logic                  o_cube_b_valid,
    output logic [1:0]            o_cube_b_resp,
    input  logic                  i_cmw_aw_valid,
    output logic                  o_cmw_aw_ready,
    input  dma_aw_t               i_cmw_aw,
    input  logic                  i_cmw_w_valid,
    output logic                  o_cmw_w_ready,
    input  dma_w_t                i_cmw_w,
    output logic                  o_cmw_b_valid,
    output logic [1:0]            o_cmw_b_resp,
    input  logic                  i_cube_ar_valid,
    output logic                  o_cube_ar_ready,
    input  dma_ar_t               i_cube_ar,
    output logic                  o_cube_r_valid,
    output dma_r_t                o_cube_r,
    input  logic                  i_cmr_ar_valid,
    output logic                  o_cmr_ar_ready,
    input  dma_ar_t               i_cmr_ar,
    output logic                  o_cmr_r_valid,
    output dma_r_t                o_cmr_r,
    input  logic                  i_img_valid,
    output logic                  o_img_ready,
    input  img_beat_t             i_img,
    input  logic                  i_grid_valid,
    output logic                  o_grid_ready,
    input  grid_beat_t            i_grid,
    input  logic                  i_list_valid,
    output logic                  o_list_ready,
    input  list_beat_t            i_list,
    input  logic                  i_out_flush,
    input  logic [AXI_ADDR_W-1:0] i_ring_base,
    input  logic                  i_claim_valid,
    input  logic [TAG_W-1:0]      i_claim_tag,
    input  logic [RING_IDX_W-1:0] i_claim_index,
    output logic                  o_claim_done_valid,
    output logic [TAG_W-1:0]      o_claim_done_tag,
    output claim_status_e         o_claim_status,
    input  logic                  i_rec_valid,
    output logic                  o_rec_ready,
    input  logic [RING_IDX_W-1:0] i_rec_index,
    input  record_t               i_rec,
    output logic                  o_rec_done_valid,
    output logic                  o_rec_done_err,
    output logic                  o_out_done_valid,
    output logic [TAG_W-1:0]      o_out_done_tag,
    output logic                  o_out_done_err,
    output logic [LIST_CAP_W-1:0] o_list_count,
    output logic [15:0]           o_list_over,
    output logic                  o_fatal,
    output logic                  o_idle
);

  // placeholder body, replaced by the unit owner
  assign o_m_axi_awvalid = '0;
  assign o_m_axi_awid = '0;
  assign o_m_axi_awaddr = '0;
  assign o_m_axi_awlen = '0;
  assign o_m_axi_awsize = '0;
  assign o_m_axi_awburst = '0;
  assign o_m_axi_awcache = '0;
  assign o_m_axi_awprot = '0;
  assign o_m_axi_awlock = '0;
  assign o_m_axi_wvalid = '0;
  assign o_m_axi_wdata = '0;
  assign o_m_axi_wstrb = '0;
  assign o_m_axi_wlast = '0;
  assign o_m_axi_bready = '0;
  assign o_m_axi_arvalid = '0;
  assign o_m_axi_arid = '0;
  assign o_m_axi_araddr = '0;
  assign o_m_axi_arlen = '0;
  assign o_m_axi_arsize = '0;
  assign o_m_axi_arburst = '0;
  assign o_m_axi_arcache = '0;
  assign o_m_axi_arprot = '0;
  assign o_m_axi_arlock = '0;
  assign o_m_axi_rready = '0;
  assign o_cube_aw_ready = '0;
  assign o_cube_w_ready = '0;
  assign o_cube_b_valid = '0;
  assign o_cube_b_resp = '0;
  assign o_cmw_aw_ready = '0;
  assign o_cmw_w_ready = '0;
  assign o_cmw_b_valid = '0;
  assign o_cmw_b_resp = '0;
  assign o_cube_ar_ready = '0;
  assign o_cube_r_valid = '0;
  assign o_cube_r = '0;
  assign o_cmr_ar_ready = '0;
  assign o_cmr_r_valid = '0;
  assign o_cmr_r = '0;
  assign o_img_ready = '0;
  assign o_grid_ready = '0;
  assign o_list_ready = '0;
  assign o_claim_done_valid = '0;
  assign o_claim_done_tag = '0;
  assign o_claim_status = CLAIM_OK;
  assign o_rec_ready = '0;
  assign o_rec_done_valid = '0;
  assign o_rec_done_err = '0;
  assign o_out_done_valid = '0;
  assign o_out_done_tag = '0;
  assign o_out_done_err = '0;
  assign o_list_count = '0;
  assign o_list_over = '0;
  assign o_fatal = '0;
  assign o_idle = '0;

endmodule
