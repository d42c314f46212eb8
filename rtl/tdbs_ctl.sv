// =============================================================================
// tdbs_ctl.sv : register file, frame sequencer and records
// =============================================================================

module tdbs_ctl
  import tdbs_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [TIME_W-1:0]      i_time_ns,
    input  logic                   i_s_axil_awvalid,
    output logic                   o_s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic [2:0]             i_s_axil_awprot,
    input  logic                   i_s_axil_wvalid,
    output logic                   o_s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic [3:0]             i_s_axil_wstrb,
    output logic                   o_s_axil_bvalid,
    input  logic                   i_s_axil_bready,
    output logic [1:0]             o_s_axil_bresp,
    input  logic                   i_s_axil_arvalid,
    output logic                   o_s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input  logic [2:0]             i_s_axil_arprot,
    output logic                   o_s_axil_rvalid,
    input  logic                   i_s_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [1:0]             o_s_axil_rresp,
    output logic                   o_irq,
    output ctx_t [NUM_CTX-1:0]     o_ctx,
    output logic                   o_tbl_wr_valid,
    output tbl_wr_t                o_tbl_wr,
    output logic [2:0]             o_tbl_refresh_valid,
    output logic [2:0]             o_tbl_refresh_bank,
    input  logic [2:0]             i_tbl_refresh_busy,
    output logic [31:0]            o_can_speed,
    output logic [TIME_W-1:0]      o_can_speed_ts,
    output logic [31:0]            o_can_yaw,
    output logic [TIME_W-1:0]      o_can_yaw_ts,
    output logic                   o_soft_reset,
    output logic                   o_discard_all,
    output logic [23:0]            o_fatal_timeout,
    output logic                   o_acq_enable,
    output cfg_t                   o_next_cfg,
    output logic                   o_start_ok,
    output logic [TAG_W-1:0]       o_start_tag,
    input  logic                   i_frame_start,
    output logic                   o_acq_drop,
    input  logic                   i_overflow_valid,
    input  logic [TAG_W-1:0]       i_overflow_tag,
    input  logic                   i_frame_end_valid,
    input  acq_stat_t              i_frame_end_stat,
    input  logic                   i_acquiring,
    input  logic                   i_rfft_sat_valid,
    input  logic [TAG_W-1:0]       i_rfft_sat_tag,
    input  logic [15:0]            i_rfft_sat_count,
    input  logic                   i_cube_done_valid,
    input  logic [TAG_W-1:0]       i_cube_done_tag,
    input  logic                   i_cube_done_err,
    output logic                   o_p1_start_valid,
    output logic [TAG_W-1:0]       o_p1_start_tag,
    output logic                   o_p1_flush,
    input  logic                   i_rd_done_valid,
    input  logic [TAG_W-1:0]       i_rd_done_tag,
    input  logic                   i_rd_done_err,
    input  logic                   i_dfft_sat_valid,
    input  logic [TAG_W-1:0]       i_dfft_sat_tag,
    input  logic [15:0]            i_dfft_sat_count,
    input  logic                   i_cfar_stat_valid,
    input  p1_stat_t               i_cfar_stat,
    input  logic                   i_p1_done_valid,
    input  logic [TAG_W-1:0]       i_p1_done_tag,
    input  logic                   i_p1_done_err,
    input  logic                   i_p1_idle,
    output logic                   o_ego_start_valid,
    output logic [TAG_W-1:0]       o_ego_start_tag,
    output logic [TIME_W-1:0]      o_ego_time,
    input  logic                   i_ego_valid,
    input  ego_t                   i_ego,
    input  logic                   i_ego_idle,
    output logic                   o_p2_start_valid,
    output logic [TAG_W-1:0]       o_p2_start_tag,
    output logic                   o_p2_flush,
    output logic                   o_grid_restart,
    output logic [TIME_W-1:0]      o_frame_time,
    input  logic                   i_p2_done_valid,
    input  logic [TAG_W-1:0]       i_p2_done_tag,
    input  p2_stat_t               i_p2_stat,
    input  logic                   i_p2_done_err,
    input  logic                   i_grid_done_valid,
    input  logic [TAG_W-1:0]       i_grid_done_tag,
    input  logic                   i_out_done_valid,
    input  logic [TAG_W-1:0]       i_out_done_tag,
    input  logic                   i_out_done_err,
    input  logic [LIST_CAP_W-1:0]  i_list_count,
    input  logic [15:0]            i_list_over,
    input  logic                   i_p2_idle,
    output logic                   o_out_flush,
    output logic [AXI_ADDR_W-1:0]  o_ring_base,
    output logic                   o_claim_valid,
    output logic [TAG_W-1:0]       o_claim_tag,
    output logic [RING_IDX_W-1:0]  o_claim_index,
    input  logic                   i_claim_done_valid,
    input  logic [TAG_W-1:0]       i_claim_done_tag,
    input  claim_status_e          i_claim_status,
    output logic                   o_rec_valid,
    input  logic                   i_rec_ready,
    output logic [RING_IDX_W-1:0]  o_rec_index,
    output record_t                o_rec,
    input  logic                   i_rec_done_valid,
    input  logic                   i_rec_done_err,
    input  logic                   i_fatal,
    input  logic                   i_dma_idle
);

  // placeholder body, replaced by the unit owner
  assign o_s_axil_awready = '0;
  assign o_s_axil_wready = '0;
  assign o_s_axil_bvalid = '0;
  assign o_s_axil_bresp = '0;
  assign o_s_axil_arready = '0;
  assign o_s_axil_rvalid = '0;
  assign o_s_axil_rdata = '0;
  assign o_s_axil_rresp = '0;
  assign o_irq = '0;
  assign o_ctx = '0;
  assign o_tbl_wr_valid = '0;
  assign o_tbl_wr = '0;
  assign o_tbl_refresh_valid = '0;
  assign o_tbl_refresh_bank = '0;
  assign o_can_speed = '0;
  assign o_can_speed_ts = '0;
  assign o_can_yaw = '0;
  assign o_can_yaw_ts = '0;
  assign o_soft_reset = '0;
  assign o_discard_all = '0;
  assign o_fatal_timeout = '0;
  assign o_acq_enable = '0;
  assign o_next_cfg = '0;
  assign o_start_ok = '0;
  assign o_start_tag = '0;
  assign o_acq_drop = '0;
  assign o_p1_start_valid = '0;
  assign o_p1_start_tag = '0;
  assign o_p1_flush = '0;
  assign o_ego_start_valid = '0;
  assign o_ego_start_tag = '0;
  assign o_ego_time = '0;
  assign o_p2_start_valid = '0;
  assign o_p2_start_tag = '0;
  assign o_p2_flush = '0;
  assign o_grid_restart = '0;
  assign o_frame_time = '0;
  assign o_out_flush = '0;
  assign o_ring_base = '0;
  assign o_claim_valid = '0;
  assign o_claim_tag = '0;
  assign o_claim_index = '0;
  assign o_rec_valid = '0;
  assign o_rec_index = '0;
  assign o_rec = '0;

endmodule
