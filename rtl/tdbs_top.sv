// =============================================================================
// tdbs_top.sv : Talavera-DBS imaging subsystem top level
// =============================================================================

module tdbs_top
  import tdbs_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [     TIME_W-1:0] i_time_ns,
    // ADC stream
    input  logic                   i_s_axis_tvalid,
    output logic                   o_s_axis_tready,
    input  logic [ AXI_DATA_W-1:0] i_s_axis_tdata,
    input  logic [    TUSER_W-1:0] i_s_axis_tuser,
    // AXI4-Lite slave
    input  logic                   i_s_axil_awvalid,
    output logic                   o_s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic [            2:0] i_s_axil_awprot,
    input  logic                   i_s_axil_wvalid,
    output logic                   o_s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic [            3:0] i_s_axil_wstrb,
    output logic                   o_s_axil_bvalid,
    input  logic                   i_s_axil_bready,
    output logic [            1:0] o_s_axil_bresp,
    input  logic                   i_s_axil_arvalid,
    output logic                   o_s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input  logic [            2:0] i_s_axil_arprot,
    output logic                   o_s_axil_rvalid,
    input  logic                   i_s_axil_rready,
    output logic [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic [            1:0] o_s_axil_rresp,
    // AXI4 master
    output logic                   o_m_axi_awvalid,
    input  logic                   i_m_axi_awready,
    output logic [   AXI_ID_W-1:0] o_m_axi_awid,
    output logic [ AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] o_m_axi_awlen,
    output logic [            2:0] o_m_axi_awsize,
    output logic [            1:0] o_m_axi_awburst,
    output logic [            3:0] o_m_axi_awcache,
    output logic [            2:0] o_m_axi_awprot,
    output logic                   o_m_axi_awlock,
    output logic                   o_m_axi_wvalid,
    input  logic                   i_m_axi_wready,
    output logic [ AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [ AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic                   o_m_axi_wlast,
    input  logic                   i_m_axi_bvalid,
    output logic                   o_m_axi_bready,
    input  logic [   AXI_ID_W-1:0] i_m_axi_bid,
    input  logic [            1:0] i_m_axi_bresp,
    output logic                   o_m_axi_arvalid,
    input  logic                   i_m_axi_arready,
    output logic [   AXI_ID_W-1:0] o_m_axi_arid,
    output logic [ AXI_ADDR_W-1:0] o_m_axi_araddr,
    output logic [  AXI_LEN_W-1:0] o_m_axi_arlen,
    output logic [            2:0] o_m_axi_arsize,
    output logic [            1:0] o_m_axi_arburst,
    output logic [            3:0] o_m_axi_arcache,
    output logic [            2:0] o_m_axi_arprot,
    output logic                   o_m_axi_arlock,
    input  logic                   i_m_axi_rvalid,
    output logic                   o_m_axi_rready,
    input  logic [   AXI_ID_W-1:0] i_m_axi_rid,
    input  logic [ AXI_DATA_W-1:0] i_m_axi_rdata,
    input  logic [            1:0] i_m_axi_rresp,
    input  logic                   i_m_axi_rlast,
    // Interrupt
    output logic                   o_irq
);

  // ===========================================================================
  // Shared control
  // ===========================================================================
  ctx_t          [   NUM_CTX-1:0] ctx;
  logic                           soft_reset;
  logic                           discard_all;
  logic          [          23:0] fatal_timeout;

  logic                           tbl_wr_valid;
  tbl_wr_t                        tbl_wr;
  logic          [           2:0] tbl_refresh_valid;
  logic          [           2:0] tbl_refresh_bank;
  logic          [           2:0] tbl_refresh_busy;

  logic          [          31:0] can_speed;
  logic          [    TIME_W-1:0] can_speed_ts;
  logic          [          31:0] can_yaw;
  logic          [    TIME_W-1:0] can_yaw_ts;

  // ===========================================================================
  // Acquisition control
  // ===========================================================================
  logic                           acq_enable;
  cfg_t                           next_cfg;
  logic                           start_ok;
  logic          [     TAG_W-1:0] start_tag;
  logic                           frame_start;
  logic                           frame_start_kept;
  logic                           chirp_start;
  logic                           axis_tready;
  logic          [    TIME_W-1:0] start_time_r;
  logic                           acq_drop;
  logic                           overflow_valid;
  logic          [     TAG_W-1:0] overflow_tag;
  logic                           frame_end_valid;
  acq_stat_t                      frame_end_stat;
  logic                           acquiring;

  logic                           itfm_valid;
  logic          [     TAG_W-1:0] itfm_tag;
  logic          [          15:0] itfm_count;
  logic                           rfft_sat_valid;
  logic          [     TAG_W-1:0] rfft_sat_tag;
  logic          [          15:0] rfft_sat_count;
  logic                           cube_done_valid;
  logic          [     TAG_W-1:0] cube_done_tag;
  logic                           cube_done_err;

  // ===========================================================================
  // Processing control
  // ===========================================================================
  logic                           p1_start_valid;
  logic          [     TAG_W-1:0] p1_start_tag;
  logic                           p1_flush;
  logic                           rd_done_valid;
  logic          [     TAG_W-1:0] rd_done_tag;
  logic                           rd_done_err;
  logic                           rd_idle;
  logic                           dfft_sat_valid;
  logic          [     TAG_W-1:0] dfft_sat_tag;
  logic          [          15:0] dfft_sat_count;
  logic                           dfft_idle;
  logic                           cfar_stat_valid;
  p1_stat_t                       cfar_stat;
  logic                           cfar_idle;
  logic                           p1_done_valid;
  logic          [     TAG_W-1:0] p1_done_tag;
  logic                           p1_done_err;
  logic                           dbf_idle;

  logic                           ego_start_valid;
  logic          [     TAG_W-1:0] ego_start_tag;
  logic          [    TIME_W-1:0] ego_time;
  logic                           ego_valid;
  ego_t                           ego;
  logic                           ego_idle;

  logic                           p2_start_valid;
  logic          [     TAG_W-1:0] p2_start_tag;
  logic                           p2_flush;
  logic                           grid_restart;
  logic          [    TIME_W-1:0] frame_time;
  logic                           p2_done_valid;
  logic          [     TAG_W-1:0] p2_done_tag;
  p2_stat_t                       p2_stat;
  logic                           p2_done_err;
  logic                           dbsm_idle;
  logic                           grid_done_valid;
  logic          [     TAG_W-1:0] grid_done_tag;
  logic                           grid_idle;

  logic                           out_flush;
  logic                           out_done_valid;
  logic          [     TAG_W-1:0] out_done_tag;
  logic                           out_done_err;
  logic          [LIST_CAP_W-1:0] list_count;
  logic          [          15:0] list_over;

  // ===========================================================================
  // Descriptor ring
  // ===========================================================================
  logic          [AXI_ADDR_W-1:0] ring_base;
  logic                           claim_valid;
  logic          [     TAG_W-1:0] claim_tag;
  logic          [RING_IDX_W-1:0] claim_index;
  logic                           claim_done_valid;
  logic          [     TAG_W-1:0] claim_done_tag;
  claim_status_e                  claim_status;
  logic                           rec_valid;
  logic                           rec_ready;
  logic          [RING_IDX_W-1:0] rec_index;
  record_t                        rec;
  logic                           rec_done_valid;
  logic                           rec_done_err;
  logic                           dma_fatal;
  logic                           dma_idle;

  // ===========================================================================
  // Streams
  // ===========================================================================
  logic                           beat_valid;
  logic                           beat_ready;
  ing_beat_t                      beat;
  logic                           smp_valid;
  logic                           smp_ready;
  smp_t                           smp;
  logic                           bin_valid;
  logic                           bin_ready;
  rbin_t                          bin;
  logic                           col_valid;
  logic                           col_ready;
  col_smp_t                       col;
  logic                           dop_valid;
  logic                           dop_ready;
  dop_smp_t                       dop;
  logic                           cfar_dop_valid;
  logic                           cfar_dop_ready;
  logic                           dbf_dop_valid;
  logic                           dbf_dop_ready;
  logic                           dec_valid;
  logic                           dec_ready;
  cfar_dec_t                      dec;
  logic                           det_valid;
  logic                           det_ready;
  det_t                           det;
  logic                           img_valid;
  logic                           img_ready;
  img_beat_t                      img;
  logic                           list_valid;
  logic                           list_ready;
  list_beat_t                     list;
  logic                           pt_valid;
  logic                           pt_ready;
  polar_t                         pt;
  logic                           grid_valid;
  logic                           grid_ready;
  grid_beat_t                     grid;

  // DMA client channels
  logic                           cube_aw_valid;
  logic                           cube_aw_ready;
  dma_aw_t                        cube_aw;
  logic                           cube_w_valid;
  logic                           cube_w_ready;
  dma_w_t                         cube_w;
  logic                           cube_b_valid;
  logic          [           1:0] cube_b_resp;
  logic                           cmw_aw_valid;
  logic                           cmw_aw_ready;
  dma_aw_t                        cmw_aw;
  logic                           cmw_w_valid;
  logic                           cmw_w_ready;
  dma_w_t                         cmw_w;
  logic                           cmw_b_valid;
  logic          [           1:0] cmw_b_resp;
  logic                           cube_ar_valid;
  logic                           cube_ar_ready;
  dma_ar_t                        cube_ar;
  logic                           cube_r_valid;
  dma_r_t                         cube_r;
  logic                           cmr_ar_valid;
  logic                           cmr_ar_ready;
  dma_ar_t                        cmr_ar;
  logic                           cmr_r_valid;
  dma_r_t                         cmr_r;

  // Doppler stream fork to cfar and dbf; each side sees valid only when the
  // other can also take the sample, so neither consumes it twice.
  assign cfar_dop_valid   = dop_valid & dbf_dop_ready;
  assign dbf_dop_valid    = dop_valid & cfar_dop_ready;
  assign dop_ready        = cfar_dop_ready & dbf_dop_ready;

  // ===========================================================================
  // Acquisition stage
  // ===========================================================================
  assign chirp_start      = i_s_axis_tvalid && o_s_axis_tready && i_s_axis_tuser[TUSER_START];

  // Ingest's ready is high through reset, so the port holds it low there
  assign o_s_axis_tready  = axis_tready && i_rst_n;

  // A start decided just before a soft reset pulses in its first cycle and is
  // dropped there, by ingest and by ctl alike
  assign frame_start_kept = frame_start && !soft_reset;

  // The start pulse comes two cycles after the chirp-start beat, and ctl takes
  // T_START from the cycle before the pulse
  always_ff @(posedge i_clk) begin
    start_time_r <= i_time_ns;
  end

  tdbs_ingest u_ingest (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_time_ns        (i_time_ns),
      .i_axis_tvalid    (i_s_axis_tvalid),
      .o_axis_tready    (axis_tready),
      .i_axis_tdata     (i_s_axis_tdata),
      .i_axis_tuser     (i_s_axis_tuser),
      .i_soft_reset     (soft_reset),
      .i_discard_all    (discard_all),
      .i_enable         (acq_enable),
      .i_next_cfg       (next_cfg),
      .i_start_ok       (start_ok),
      .i_start_tag      (start_tag),
      .o_frame_start    (frame_start),
      .i_acq_drop       (acq_drop),
      .o_overflow_valid (overflow_valid),
      .o_overflow_tag   (overflow_tag),
      .o_frame_end_valid(frame_end_valid),
      .o_frame_end_stat (frame_end_stat),
      .o_acquiring      (acquiring),
      .o_beat_valid     (beat_valid),
      .i_beat_ready     (beat_ready),
      .o_beat           (beat)
  );

  tdbs_itfm u_itfm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctx       (ctx),
      .i_soft_reset(soft_reset),
      .i_beat_valid(beat_valid),
      .o_beat_ready(beat_ready),
      .i_beat      (beat),
      .o_smp_valid (smp_valid),
      .i_smp_ready (smp_ready),
      .o_smp       (smp)
  );

  // The chirp store reports its burst count on the frame's FRAME_END token
  assign itfm_valid = smp_valid && smp_ready && (smp.kind == TOK_FRAME_END);
  assign itfm_tag   = smp.tag;
  assign itfm_count = smp.sample[15:0];

  tdbs_rfft u_rfft (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_ctx              (ctx),
      .i_soft_reset       (soft_reset),
      .i_tbl_wr_valid     (tbl_wr_valid),
      .i_tbl_wr           (tbl_wr),
      .i_tbl_refresh_valid(tbl_refresh_valid[TBL_RWIN]),
      .i_tbl_refresh_bank (tbl_refresh_bank[TBL_RWIN]),
      .o_tbl_refresh_busy (tbl_refresh_busy[TBL_RWIN]),
      .i_smp_valid        (smp_valid),
      .o_smp_ready        (smp_ready),
      .i_smp              (smp),
      .o_bin_valid        (bin_valid),
      .i_bin_ready        (bin_ready),
      .o_bin              (bin),
      .o_sat_valid        (rfft_sat_valid),
      .o_sat_tag          (rfft_sat_tag),
      .o_sat_count        (rfft_sat_count)
  );

  tdbs_cube u_cube (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx            (ctx),
      .i_soft_reset     (soft_reset),
      .i_bin_valid      (bin_valid),
      .o_bin_ready      (bin_ready),
      .i_bin            (bin),
      .o_wr_aw_valid    (cube_aw_valid),
      .i_wr_aw_ready    (cube_aw_ready),
      .o_wr_aw          (cube_aw),
      .o_wr_w_valid     (cube_w_valid),
      .i_wr_w_ready     (cube_w_ready),
      .o_wr_w           (cube_w),
      .i_wr_b_valid     (cube_b_valid),
      .i_wr_b_resp      (cube_b_resp),
      .o_cube_done_valid(cube_done_valid),
      .o_cube_done_tag  (cube_done_tag),
      .o_cube_done_err  (cube_done_err),
      .i_p1_start_valid (p1_start_valid),
      .i_p1_start_tag   (p1_start_tag),
      .i_p1_flush       (p1_flush),
      .o_rd_ar_valid    (cube_ar_valid),
      .i_rd_ar_ready    (cube_ar_ready),
      .o_rd_ar          (cube_ar),
      .i_rd_r_valid     (cube_r_valid),
      .i_rd_r           (cube_r),
      .o_col_valid      (col_valid),
      .i_col_ready      (col_ready),
      .o_col            (col),
      .o_rd_done_valid  (rd_done_valid),
      .o_rd_done_tag    (rd_done_tag),
      .o_rd_done_err    (rd_done_err),
      .o_rd_idle        (rd_idle)
  );

  // ===========================================================================
  // Pass 1
  // ===========================================================================
  tdbs_dfft u_dfft (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_ctx              (ctx),
      .i_soft_reset       (soft_reset),
      .i_flush            (p1_flush),
      .i_tbl_wr_valid     (tbl_wr_valid),
      .i_tbl_wr           (tbl_wr),
      .i_tbl_refresh_valid(tbl_refresh_valid[TBL_DWIN]),
      .i_tbl_refresh_bank (tbl_refresh_bank[TBL_DWIN]),
      .o_tbl_refresh_busy (tbl_refresh_busy[TBL_DWIN]),
      .i_col_valid        (col_valid),
      .o_col_ready        (col_ready),
      .i_col              (col),
      .o_dop_valid        (dop_valid),
      .i_dop_ready        (dop_ready),
      .o_dop              (dop),
      .o_sat_valid        (dfft_sat_valid),
      .o_sat_tag          (dfft_sat_tag),
      .o_sat_count        (dfft_sat_count),
      .o_idle             (dfft_idle)
  );

  tdbs_cfar u_cfar (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctx       (ctx),
      .i_soft_reset(soft_reset),
      .i_flush     (p1_flush),
      .i_dop_valid (cfar_dop_valid),
      .o_dop_ready (cfar_dop_ready),
      .i_dop       (dop),
      .o_dec_valid (dec_valid),
      .i_dec_ready (dec_ready),
      .o_dec       (dec),
      .o_stat_valid(cfar_stat_valid),
      .o_stat      (cfar_stat),
      .o_idle      (cfar_idle)
  );

  tdbs_dbf u_dbf (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_ctx              (ctx),
      .i_soft_reset       (soft_reset),
      .i_flush            (p1_flush),
      .i_tbl_wr_valid     (tbl_wr_valid),
      .i_tbl_wr           (tbl_wr),
      .i_tbl_refresh_valid(tbl_refresh_valid[TBL_CAL]),
      .i_tbl_refresh_bank (tbl_refresh_bank[TBL_CAL]),
      .o_tbl_refresh_busy (tbl_refresh_busy[TBL_CAL]),
      .i_dop_valid        (dbf_dop_valid),
      .o_dop_ready        (dbf_dop_ready),
      .i_dop              (dop),
      .i_dec_valid        (dec_valid),
      .o_dec_ready        (dec_ready),
      .i_dec              (dec),
      .o_cm_aw_valid      (cmw_aw_valid),
      .i_cm_aw_ready      (cmw_aw_ready),
      .o_cm_aw            (cmw_aw),
      .o_cm_w_valid       (cmw_w_valid),
      .i_cm_w_ready       (cmw_w_ready),
      .o_cm_w             (cmw_w),
      .i_cm_b_valid       (cmw_b_valid),
      .i_cm_b_resp        (cmw_b_resp),
      .o_det_valid        (det_valid),
      .i_det_ready        (det_ready),
      .o_det              (det),
      .o_p1_done_valid    (p1_done_valid),
      .o_p1_done_tag      (p1_done_tag),
      .o_p1_done_err      (p1_done_err),
      .o_idle             (dbf_idle)
  );

  // ===========================================================================
  // Ego and pass 2
  // ===========================================================================
  tdbs_ego u_ego (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx            (ctx),
      .i_soft_reset     (soft_reset),
      .i_flush          (p1_flush),
      .i_det_valid      (det_valid),
      .o_det_ready      (det_ready),
      .i_det            (det),
      .i_ego_start_valid(ego_start_valid),
      .i_ego_start_tag  (ego_start_tag),
      .i_ego_time       (ego_time),
      .i_can_speed      (can_speed),
      .i_can_speed_ts   (can_speed_ts),
      .i_can_yaw        (can_yaw),
      .i_can_yaw_ts     (can_yaw_ts),
      .o_ego_valid      (ego_valid),
      .o_ego            (ego),
      .o_idle           (ego_idle)
  );

  tdbs_dbsm u_dbsm (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx           (ctx),
      .i_soft_reset    (soft_reset),
      .i_flush         (p2_flush),
      .i_p2_start_valid(p2_start_valid),
      .i_p2_start_tag  (p2_start_tag),
      .i_ego           (ego),
      .o_cm_ar_valid   (cmr_ar_valid),
      .i_cm_ar_ready   (cmr_ar_ready),
      .o_cm_ar         (cmr_ar),
      .i_cm_r_valid    (cmr_r_valid),
      .i_cm_r          (cmr_r),
      .o_img_valid     (img_valid),
      .i_img_ready     (img_ready),
      .o_img           (img),
      .o_list_valid    (list_valid),
      .i_list_ready    (list_ready),
      .o_list          (list),
      .o_pt_valid      (pt_valid),
      .i_pt_ready      (pt_ready),
      .o_pt            (pt),
      .o_p2_done_valid (p2_done_valid),
      .o_p2_done_tag   (p2_done_tag),
      .o_p2_stat       (p2_stat),
      .o_p2_done_err   (p2_done_err),
      .o_idle          (dbsm_idle)
  );

  tdbs_grid u_grid (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx            (ctx),
      .i_soft_reset     (soft_reset),
      .i_flush          (p2_flush),
      .i_p2_start_valid (p2_start_valid),
      .i_p2_start_tag   (p2_start_tag),
      .i_grid_restart   (grid_restart),
      .i_ego            (ego),
      .i_frame_time     (frame_time),
      .i_pt_valid       (pt_valid),
      .o_pt_ready       (pt_ready),
      .i_pt             (pt),
      .o_grid_valid     (grid_valid),
      .i_grid_ready     (grid_ready),
      .o_grid           (grid),
      .o_grid_done_valid(grid_done_valid),
      .o_grid_done_tag  (grid_done_tag),
      .o_idle           (grid_idle)
  );

  // ===========================================================================
  // AXI4 master, output writers and descriptor ring
  // ===========================================================================
  tdbs_dma u_dma (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_soft_reset      (soft_reset),
      .i_fatal_timeout   (fatal_timeout),
      .o_m_axi_awvalid   (o_m_axi_awvalid),
      .i_m_axi_awready   (i_m_axi_awready),
      .o_m_axi_awid      (o_m_axi_awid),
      .o_m_axi_awaddr    (o_m_axi_awaddr),
      .o_m_axi_awlen     (o_m_axi_awlen),
      .o_m_axi_awsize    (o_m_axi_awsize),
      .o_m_axi_awburst   (o_m_axi_awburst),
      .o_m_axi_awcache   (o_m_axi_awcache),
      .o_m_axi_awprot    (o_m_axi_awprot),
      .o_m_axi_awlock    (o_m_axi_awlock),
      .o_m_axi_wvalid    (o_m_axi_wvalid),
      .i_m_axi_wready    (i_m_axi_wready),
      .o_m_axi_wdata     (o_m_axi_wdata),
      .o_m_axi_wstrb     (o_m_axi_wstrb),
      .o_m_axi_wlast     (o_m_axi_wlast),
      .i_m_axi_bvalid    (i_m_axi_bvalid),
      .o_m_axi_bready    (o_m_axi_bready),
      .i_m_axi_bid       (i_m_axi_bid),
      .i_m_axi_bresp     (i_m_axi_bresp),
      .o_m_axi_arvalid   (o_m_axi_arvalid),
      .i_m_axi_arready   (i_m_axi_arready),
      .o_m_axi_arid      (o_m_axi_arid),
      .o_m_axi_araddr    (o_m_axi_araddr),
      .o_m_axi_arlen     (o_m_axi_arlen),
      .o_m_axi_arsize    (o_m_axi_arsize),
      .o_m_axi_arburst   (o_m_axi_arburst),
      .o_m_axi_arcache   (o_m_axi_arcache),
      .o_m_axi_arprot    (o_m_axi_arprot),
      .o_m_axi_arlock    (o_m_axi_arlock),
      .i_m_axi_rvalid    (i_m_axi_rvalid),
      .o_m_axi_rready    (o_m_axi_rready),
      .i_m_axi_rid       (i_m_axi_rid),
      .i_m_axi_rdata     (i_m_axi_rdata),
      .i_m_axi_rresp     (i_m_axi_rresp),
      .i_m_axi_rlast     (i_m_axi_rlast),
      .i_cube_aw_valid   (cube_aw_valid),
      .o_cube_aw_ready   (cube_aw_ready),
      .i_cube_aw         (cube_aw),
      .i_cube_w_valid    (cube_w_valid),
      .o_cube_w_ready    (cube_w_ready),
      .i_cube_w          (cube_w),
      .o_cube_b_valid    (cube_b_valid),
      .o_cube_b_resp     (cube_b_resp),
      .i_cmw_aw_valid    (cmw_aw_valid),
      .o_cmw_aw_ready    (cmw_aw_ready),
      .i_cmw_aw          (cmw_aw),
      .i_cmw_w_valid     (cmw_w_valid),
      .o_cmw_w_ready     (cmw_w_ready),
      .i_cmw_w           (cmw_w),
      .o_cmw_b_valid     (cmw_b_valid),
      .o_cmw_b_resp      (cmw_b_resp),
      .i_cube_ar_valid   (cube_ar_valid),
      .o_cube_ar_ready   (cube_ar_ready),
      .i_cube_ar         (cube_ar),
      .o_cube_r_valid    (cube_r_valid),
      .o_cube_r          (cube_r),
      .i_cmr_ar_valid    (cmr_ar_valid),
      .o_cmr_ar_ready    (cmr_ar_ready),
      .i_cmr_ar          (cmr_ar),
      .o_cmr_r_valid     (cmr_r_valid),
      .o_cmr_r           (cmr_r),
      .i_img_valid       (img_valid),
      .o_img_ready       (img_ready),
      .i_img             (img),
      .i_grid_valid      (grid_valid),
      .o_grid_ready      (grid_ready),
      .i_grid            (grid),
      .i_list_valid      (list_valid),
      .o_list_ready      (list_ready),
      .i_list            (list),
      .i_out_flush       (out_flush),
      .i_ring_base       (ring_base),
      .i_claim_valid     (claim_valid),
      .i_claim_tag       (claim_tag),
      .i_claim_index     (claim_index),
      .o_claim_done_valid(claim_done_valid),
      .o_claim_done_tag  (claim_done_tag),
      .o_claim_status    (claim_status),
      .i_rec_valid       (rec_valid),
      .o_rec_ready       (rec_ready),
      .i_rec_index       (rec_index),
      .i_rec             (rec),
      .o_rec_done_valid  (rec_done_valid),
      .o_rec_done_err    (rec_done_err),
      .o_out_done_valid  (out_done_valid),
      .o_out_done_tag    (out_done_tag),
      .o_out_done_err    (out_done_err),
      .o_list_count      (list_count),
      .o_list_over       (list_over),
      .o_fatal           (dma_fatal),
      .o_idle            (dma_idle)
  );

  // ===========================================================================
  // Registers, sequencer and records
  // ===========================================================================
  tdbs_ctl u_ctl (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_time_ns          (start_time_r),
      .i_s_axil_awvalid   (i_s_axil_awvalid),
      .o_s_axil_awready   (o_s_axil_awready),
      .i_s_axil_awaddr    (i_s_axil_awaddr),
      .i_s_axil_awprot    (i_s_axil_awprot),
      .i_s_axil_wvalid    (i_s_axil_wvalid),
      .o_s_axil_wready    (o_s_axil_wready),
      .i_s_axil_wdata     (i_s_axil_wdata),
      .i_s_axil_wstrb     (i_s_axil_wstrb),
      .o_s_axil_bvalid    (o_s_axil_bvalid),
      .i_s_axil_bready    (i_s_axil_bready),
      .o_s_axil_bresp     (o_s_axil_bresp),
      .i_s_axil_arvalid   (i_s_axil_arvalid),
      .o_s_axil_arready   (o_s_axil_arready),
      .i_s_axil_araddr    (i_s_axil_araddr),
      .i_s_axil_arprot    (i_s_axil_arprot),
      .o_s_axil_rvalid    (o_s_axil_rvalid),
      .i_s_axil_rready    (i_s_axil_rready),
      .o_s_axil_rdata     (o_s_axil_rdata),
      .o_s_axil_rresp     (o_s_axil_rresp),
      .o_irq              (o_irq),
      .o_ctx              (ctx),
      .o_tbl_wr_valid     (tbl_wr_valid),
      .o_tbl_wr           (tbl_wr),
      .o_tbl_refresh_valid(tbl_refresh_valid),
      .o_tbl_refresh_bank (tbl_refresh_bank),
      .i_tbl_refresh_busy (tbl_refresh_busy),
      .o_can_speed        (can_speed),
      .o_can_speed_ts     (can_speed_ts),
      .o_can_yaw          (can_yaw),
      .o_can_yaw_ts       (can_yaw_ts),
      .o_soft_reset       (soft_reset),
      .o_discard_all      (discard_all),
      .o_fatal_timeout    (fatal_timeout),
      .o_acq_enable       (acq_enable),
      .i_chirp_start      (chirp_start),
      .o_next_cfg         (next_cfg),
      .o_start_ok         (start_ok),
      .o_start_tag        (start_tag),
      .i_frame_start      (frame_start_kept),
      .o_acq_drop         (acq_drop),
      .i_overflow_valid   (overflow_valid),
      .i_overflow_tag     (overflow_tag),
      .i_frame_end_valid  (frame_end_valid),
      .i_frame_end_stat   (frame_end_stat),
      .i_acquiring        (acquiring),
      .i_itfm_valid       (itfm_valid),
      .i_itfm_tag         (itfm_tag),
      .i_itfm_count       (itfm_count),
      .i_rfft_sat_valid   (rfft_sat_valid),
      .i_rfft_sat_tag     (rfft_sat_tag),
      .i_rfft_sat_count   (rfft_sat_count),
      .i_cube_done_valid  (cube_done_valid),
      .i_cube_done_tag    (cube_done_tag),
      .i_cube_done_err    (cube_done_err),
      .o_p1_start_valid   (p1_start_valid),
      .o_p1_start_tag     (p1_start_tag),
      .o_p1_flush         (p1_flush),
      .i_rd_done_valid    (rd_done_valid),
      .i_rd_done_tag      (rd_done_tag),
      .i_rd_done_err      (rd_done_err),
      .i_dfft_sat_valid   (dfft_sat_valid),
      .i_dfft_sat_tag     (dfft_sat_tag),
      .i_dfft_sat_count   (dfft_sat_count),
      .i_cfar_stat_valid  (cfar_stat_valid),
      .i_cfar_stat        (cfar_stat),
      .i_p1_done_valid    (p1_done_valid),
      .i_p1_done_tag      (p1_done_tag),
      .i_p1_done_err      (p1_done_err),
      .i_p1_idle          (rd_idle & dfft_idle & cfar_idle & dbf_idle),
      .o_ego_start_valid  (ego_start_valid),
      .o_ego_start_tag    (ego_start_tag),
      .o_ego_time         (ego_time),
      .i_ego_valid        (ego_valid),
      .i_ego              (ego),
      .i_ego_idle         (ego_idle),
      .o_p2_start_valid   (p2_start_valid),
      .o_p2_start_tag     (p2_start_tag),
      .o_p2_flush         (p2_flush),
      .o_grid_restart     (grid_restart),
      .o_frame_time       (frame_time),
      .i_p2_done_valid    (p2_done_valid),
      .i_p2_done_tag      (p2_done_tag),
      .i_p2_stat          (p2_stat),
      .i_p2_done_err      (p2_done_err),
      .i_grid_done_valid  (grid_done_valid),
      .i_grid_done_tag    (grid_done_tag),
      .i_out_done_valid   (out_done_valid),
      .i_out_done_tag     (out_done_tag),
      .i_out_done_err     (out_done_err),
      .i_list_count       (list_count),
      .i_list_over        (list_over),
      .i_p2_idle          (dbsm_idle & grid_idle),
      .o_out_flush        (out_flush),
      .o_ring_base        (ring_base),
      .o_claim_valid      (claim_valid),
      .o_claim_tag        (claim_tag),
      .o_claim_index      (claim_index),
      .i_claim_done_valid (claim_done_valid),
      .i_claim_done_tag   (claim_done_tag),
      .i_claim_status     (claim_status),
      .o_rec_valid        (rec_valid),
      .i_rec_ready        (rec_ready),
      .o_rec_index        (rec_index),
      .o_rec              (rec),
      .i_rec_done_valid   (rec_done_valid),
      .i_rec_done_err     (rec_done_err),
      .i_fatal            (dma_fatal),
      .i_dma_idle         (dma_idle)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // Ports in reset
  a_reset_ports_closed :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |->
                   !o_s_axis_tready && !o_s_axil_awready && !o_s_axil_wready && !o_s_axil_arready &&
                   !o_s_axil_bvalid && !o_s_axil_rvalid && !o_m_axi_awvalid && !o_m_axi_wvalid &&
                   !o_m_axi_arvalid && !o_m_axi_bready && !o_m_axi_rready && !o_irq);

  a_reset_ports_open :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |->
                   o_s_axis_tready && o_s_axil_awready && o_s_axil_wready && o_s_axil_arready &&
                   o_m_axi_bready && o_m_axi_rready);

  a_irq_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_irq));

  // ADC stream
  a_axis_ready_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !soft_reset |=> o_s_axis_tready);

  a_axis_ready_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) soft_reset |=> !o_s_axis_tready);

  // Only a beat taken in the first soft-reset cycle is discarded before ingest
  a_axis_beat_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_s_axis_tvalid && o_s_axis_tready && !soft_reset |=> u_ingest.s0_valid_r);

  a_frame_start_from_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_start |-> $past(chirp_start, 2));

  // Doppler fork
  a_fork_cfar_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (cfar_dop_valid && cfar_dop_ready) == (dop_valid && dop_ready));

  a_fork_dbf_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (dbf_dop_valid && dbf_dop_ready) == (dop_valid && dop_ready));

  a_fork_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   dop_valid && !dop_ready && !p1_flush && !soft_reset |=> dop_valid && $stable(
      dop
  ));

  // AXI4 master requests
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_m_axi_awvalid && !i_m_axi_awready |=> o_m_axi_awvalid && $stable(
      {
        o_m_axi_awid,
        o_m_axi_awaddr,
        o_m_axi_awlen,
        o_m_axi_awsize,
        o_m_axi_awburst,
        o_m_axi_awcache,
        o_m_axi_awprot,
        o_m_axi_awlock
      }
  ));

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_m_axi_wvalid && !i_m_axi_wready |=> o_m_axi_wvalid && $stable(
      {o_m_axi_wdata, o_m_axi_wstrb, o_m_axi_wlast}
  ));

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_m_axi_arvalid && !i_m_axi_arready |=> o_m_axi_arvalid && $stable(
      {
        o_m_axi_arid,
        o_m_axi_araddr,
        o_m_axi_arlen,
        o_m_axi_arsize,
        o_m_axi_arburst,
        o_m_axi_arcache,
        o_m_axi_arprot,
        o_m_axi_arlock
      }
  ));

  // Burst form
  localparam logic [2:0] SIZE_16_BYTES = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_NORMAL = 4'b0011;

  // A burst ends within its 256-byte block
  a_aw_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_m_axi_awvalid |-> o_m_axi_awlen < AXI_LEN_W'(BURST_BEATS) &&
                   o_m_axi_awsize == SIZE_16_BYTES && o_m_axi_awburst == BURST_INCR &&
                   o_m_axi_awcache == CACHE_NORMAL && o_m_axi_awprot == '0 && !o_m_axi_awlock &&
                   o_m_axi_awaddr[3:0] == '0 &&
                   {1'b0, o_m_axi_awaddr[7:4]} + 5'(o_m_axi_awlen) < 5'(BURST_BEATS));

  a_ar_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_m_axi_arvalid |-> o_m_axi_arlen < AXI_LEN_W'(BURST_BEATS) &&
                   o_m_axi_arsize == SIZE_16_BYTES && o_m_axi_arburst == BURST_INCR &&
                   o_m_axi_arcache == CACHE_NORMAL && o_m_axi_arprot == '0 && !o_m_axi_arlock &&
                   o_m_axi_araddr[3:0] == '0 &&
                   {1'b0, o_m_axi_araddr[7:4]} + 5'(o_m_axi_arlen) < 5'(BURST_BEATS));

  // Outstanding bursts
  logic [5:0] reads_open_r;
  logic [5:0] writes_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_open_r  <= '0;
      writes_open_r <= '0;
    end else begin
      reads_open_r <= reads_open_r + 6'(o_m_axi_arvalid && i_m_axi_arready) -
          6'(i_m_axi_rvalid && o_m_axi_rready && i_m_axi_rlast);
      writes_open_r <= writes_open_r + 6'(o_m_axi_awvalid && i_m_axi_awready) -
          6'(i_m_axi_bvalid && o_m_axi_bready);
    end
  end

  a_reads_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reads_open_r <= 6'(MAX_OUTSTANDING));

  a_writes_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) writes_open_r <= 6'(MAX_OUTSTANDING));

  // Flushes and soft reset end only on idle units
  a_p1_flush_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   p1_flush && !(rd_idle && dfft_idle && cfar_idle && dbf_idle && ego_idle) |=>
                   p1_flush || soft_reset);

  a_p2_flush_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   p2_flush && !(dbsm_idle && grid_idle && dma_idle) |=> p2_flush || soft_reset);

  a_soft_reset_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   soft_reset && !(rd_idle && dfft_idle && cfar_idle && dbf_idle && ego_idle &&
                                   dbsm_idle && grid_idle && dma_idle) |=>
                   soft_reset || discard_all);

  a_p1_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p1_start_valid |-> rd_idle);

  // ctl keeps its own copy of the grid start for the pose bits
  a_grid_start_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   p2_start_valid && !soft_reset |->
                   (u_grid.start_pending_r || grid_restart) ==
                   (u_ctl.u_seq.grid_first_r || grid_restart));
`endif

endmodule
