// =============================================================================
// tdbs_dma.sv : AXI4 master, writers and descriptor ring
// =============================================================================

module tdbs_dma
  import tdbs_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_soft_reset,
    input  logic          [          23:0] i_fatal_timeout,
    output logic                           o_m_axi_awvalid,
    input  logic                           i_m_axi_awready,
    output logic          [  AXI_ID_W-1:0] o_m_axi_awid,
    output logic          [AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic          [ AXI_LEN_W-1:0] o_m_axi_awlen,
    output logic          [           2:0] o_m_axi_awsize,
    output logic          [           1:0] o_m_axi_awburst,
    output logic          [           3:0] o_m_axi_awcache,
    output logic          [           2:0] o_m_axi_awprot,
    output logic                           o_m_axi_awlock,
    output logic                           o_m_axi_wvalid,
    input  logic                           i_m_axi_wready,
    output logic          [AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic          [AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic                           o_m_axi_wlast,
    input  logic                           i_m_axi_bvalid,
    output logic                           o_m_axi_bready,
    input  logic          [  AXI_ID_W-1:0] i_m_axi_bid,
    input  logic          [           1:0] i_m_axi_bresp,
    output logic                           o_m_axi_arvalid,
    input  logic                           i_m_axi_arready,
    output logic          [  AXI_ID_W-1:0] o_m_axi_arid,
    output logic          [AXI_ADDR_W-1:0] o_m_axi_araddr,
    output logic          [ AXI_LEN_W-1:0] o_m_axi_arlen,
    output logic          [           2:0] o_m_axi_arsize,
    output logic          [           1:0] o_m_axi_arburst,
    output logic          [           3:0] o_m_axi_arcache,
    output logic          [           2:0] o_m_axi_arprot,
    output logic                           o_m_axi_arlock,
    input  logic                           i_m_axi_rvalid,
    output logic                           o_m_axi_rready,
    input  logic          [  AXI_ID_W-1:0] i_m_axi_rid,
    input  logic          [AXI_DATA_W-1:0] i_m_axi_rdata,
    input  logic          [           1:0] i_m_axi_rresp,
    input  logic                           i_m_axi_rlast,
    input  logic                           i_cube_aw_valid,
    output logic                           o_cube_aw_ready,
    input  dma_aw_t                        i_cube_aw,
    input  logic                           i_cube_w_valid,
    output logic                           o_cube_w_ready,
    input  dma_w_t                         i_cube_w,
    output logic                           o_cube_b_valid,
    output logic          [           1:0] o_cube_b_resp,
    input  logic                           i_cmw_aw_valid,
    output logic                           o_cmw_aw_ready,
    input  dma_aw_t                        i_cmw_aw,
    input  logic                           i_cmw_w_valid,
    output logic                           o_cmw_w_ready,
    input  dma_w_t                         i_cmw_w,
    output logic                           o_cmw_b_valid,
    output logic          [           1:0] o_cmw_b_resp,
    input  logic                           i_cube_ar_valid,
    output logic                           o_cube_ar_ready,
    input  dma_ar_t                        i_cube_ar,
    output logic                           o_cube_r_valid,
    output dma_r_t                         o_cube_r,
    input  logic                           i_cmr_ar_valid,
    output logic                           o_cmr_ar_ready,
    input  dma_ar_t                        i_cmr_ar,
    output logic                           o_cmr_r_valid,
    output dma_r_t                         o_cmr_r,
    input  logic                           i_img_valid,
    output logic                           o_img_ready,
    input  img_beat_t                      i_img,
    input  logic                           i_grid_valid,
    output logic                           o_grid_ready,
    input  grid_beat_t                     i_grid,
    input  logic                           i_list_valid,
    output logic                           o_list_ready,
    input  list_beat_t                     i_list,
    input  logic                           i_out_flush,
    input  logic          [AXI_ADDR_W-1:0] i_ring_base,
    input  logic                           i_claim_valid,
    input  logic          [     TAG_W-1:0] i_claim_tag,
    input  logic          [RING_IDX_W-1:0] i_claim_index,
    output logic                           o_claim_done_valid,
    output logic          [     TAG_W-1:0] o_claim_done_tag,
    output claim_status_e                  o_claim_status,
    input  logic                           i_rec_valid,
    output logic                           o_rec_ready,
    input  logic          [RING_IDX_W-1:0] i_rec_index,
    input  record_t                        i_rec,
    output logic                           o_rec_done_valid,
    output logic                           o_rec_done_err,
    output logic                           o_out_done_valid,
    output logic          [     TAG_W-1:0] o_out_done_tag,
    output logic                           o_out_done_err,
    output logic          [LIST_CAP_W-1:0] o_list_count,
    output logic          [          15:0] o_list_over,
    output logic                           o_fatal,
    output logic                           o_idle
);

  localparam int NUM_WR = 6;
  localparam int CNT_W = $clog2(MAX_OUTSTANDING + 1);

  // ===========================================================================
  // Client request buffers
  // ===========================================================================
  // Every client request passes a skid buffer, so no ready returned to a unit
  // depends on a valid in the same cycle. A request taken here counts as
  // granted for the client, which drains its W beats as for any grant.
  logic    cube_aw_valid;
  logic    cube_aw_ready;
  dma_aw_t cube_aw;
  logic    cmw_aw_valid;
  logic    cmw_aw_ready;
  dma_aw_t cmw_aw;
  logic    cube_ar_valid;
  logic    cube_ar_ready;
  dma_ar_t cube_ar;
  logic    cmr_ar_valid;
  logic    cmr_ar_ready;
  dma_ar_t cmr_ar;

  tdbs_skid #(
      .WIDTH($bits(dma_aw_t))
  ) u_cube_aw_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cube_aw_valid),
      .o_ready(o_cube_aw_ready),
      .i_data (i_cube_aw),
      .o_valid(cube_aw_valid),
      .i_ready(cube_aw_ready),
      .o_data (cube_aw)
  );

  tdbs_skid #(
      .WIDTH($bits(dma_aw_t))
  ) u_cmw_aw_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cmw_aw_valid),
      .o_ready(o_cmw_aw_ready),
      .i_data (i_cmw_aw),
      .o_valid(cmw_aw_valid),
      .i_ready(cmw_aw_ready),
      .o_data (cmw_aw)
  );

  tdbs_skid #(
      .WIDTH($bits(dma_ar_t))
  ) u_cube_ar_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cube_ar_valid),
      .o_ready(o_cube_ar_ready),
      .i_data (i_cube_ar),
      .o_valid(cube_ar_valid),
      .i_ready(cube_ar_ready),
      .o_data (cube_ar)
  );

  tdbs_skid #(
      .WIDTH($bits(dma_ar_t))
  ) u_cmr_ar_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cmr_ar_valid),
      .o_ready(o_cmr_ar_ready),
      .i_data (i_cmr_ar),
      .o_valid(cmr_ar_valid),
      .i_ready(cmr_ar_ready),
      .o_data (cmr_ar)
  );

  // ===========================================================================
  // Write clients, indexed by write ID
  // ===========================================================================
  logic    [NUM_WR-1:0] aw_valid;
  logic    [NUM_WR-1:0] aw_ready;
  dma_aw_t [NUM_WR-1:0] aw;
  logic    [NUM_WR-1:0] w_valid;
  logic    [NUM_WR-1:0] w_ready;
  dma_w_t  [NUM_WR-1:0] w;
  logic    [NUM_WR-1:0] b_valid;
  logic    [       1:0] b_resp;
  logic    [ CNT_W-1:0] wr_outstanding;
  logic                 w_pending;

  assign aw_valid[WID_CUBE] = cube_aw_valid;
  assign aw[WID_CUBE]       = cube_aw;
  assign w_valid[WID_CUBE]  = i_cube_w_valid;
  assign w[WID_CUBE]        = i_cube_w;
  assign cube_aw_ready      = aw_ready[WID_CUBE];
  assign o_cube_w_ready     = w_ready[WID_CUBE];
  assign o_cube_b_valid     = b_valid[WID_CUBE];
  assign o_cube_b_resp      = b_resp;

  assign aw_valid[WID_CMAP] = cmw_aw_valid;
  assign aw[WID_CMAP]       = cmw_aw;
  assign w_valid[WID_CMAP]  = i_cmw_w_valid;
  assign w[WID_CMAP]        = i_cmw_w;
  assign cmw_aw_ready       = aw_ready[WID_CMAP];
  assign o_cmw_w_ready      = w_ready[WID_CMAP];
  assign o_cmw_b_valid      = b_valid[WID_CMAP];
  assign o_cmw_b_resp       = b_resp;

  tdbs_dma_wr #(
      .NUM_CLIENTS(NUM_WR)
  ) u_wr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_aw_valid   (aw_valid),
      .o_aw_ready   (aw_ready),
      .i_aw         (aw),
      .i_w_valid    (w_valid),
      .o_w_ready    (w_ready),
      .i_w          (w),
      .o_b_valid    (b_valid),
      .o_b_resp     (b_resp),
      .o_awvalid    (o_m_axi_awvalid),
      .i_awready    (i_m_axi_awready),
      .o_awid       (o_m_axi_awid),
      .o_awaddr     (o_m_axi_awaddr),
      .o_awlen      (o_m_axi_awlen),
      .o_wvalid     (o_m_axi_wvalid),
      .i_wready     (i_m_axi_wready),
      .o_wdata      (o_m_axi_wdata),
      .o_wstrb      (o_m_axi_wstrb),
      .o_wlast      (o_m_axi_wlast),
      .i_bvalid     (i_m_axi_bvalid),
      .o_bready     (o_m_axi_bready),
      .i_bid        (i_m_axi_bid),
      .i_bresp      (i_m_axi_bresp),
      .o_outstanding(wr_outstanding),
      .o_w_pending  (w_pending)
  );

  assign o_m_axi_awsize  = 3'd4;
  assign o_m_axi_awburst = 2'b01;
  assign o_m_axi_awcache = 4'b0011;
  assign o_m_axi_awprot  = 3'b000;
  assign o_m_axi_awlock  = 1'b0;
  assign o_m_axi_arsize  = 3'd4;
  assign o_m_axi_arburst = 2'b01;
  assign o_m_axi_arcache = 4'b0011;
  assign o_m_axi_arprot  = 3'b000;
  assign o_m_axi_arlock  = 1'b0;

  // ===========================================================================
  // Read clients
  // ===========================================================================
  logic                desc_ar_valid;
  logic                desc_ar_ready;
  dma_ar_t             desc_ar;
  logic                desc_r_valid;
  dma_r_t              desc_r;
  logic    [CNT_W-1:0] rd_outstanding;

  tdbs_dma_rd u_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cube_ar_valid(cube_ar_valid),
      .o_cube_ar_ready(cube_ar_ready),
      .i_cube_ar      (cube_ar),
      .o_cube_r_valid (o_cube_r_valid),
      .o_cube_r       (o_cube_r),
      .i_cmr_ar_valid (cmr_ar_valid),
      .o_cmr_ar_ready (cmr_ar_ready),
      .i_cmr_ar       (cmr_ar),
      .o_cmr_r_valid  (o_cmr_r_valid),
      .o_cmr_r        (o_cmr_r),
      .i_desc_ar_valid(desc_ar_valid),
      .o_desc_ar_ready(desc_ar_ready),
      .i_desc_ar      (desc_ar),
      .o_desc_r_valid (desc_r_valid),
      .o_desc_r       (desc_r),
      .o_arvalid      (o_m_axi_arvalid),
      .i_arready      (i_m_axi_arready),
      .o_arid         (o_m_axi_arid),
      .o_araddr       (o_m_axi_araddr),
      .o_arlen        (o_m_axi_arlen),
      .i_rvalid       (i_m_axi_rvalid),
      .o_rready       (o_m_axi_rready),
      .i_rid          (i_m_axi_rid),
      .i_rdata        (i_m_axi_rdata),
      .i_rresp        (i_m_axi_rresp),
      .i_rlast        (i_m_axi_rlast),
      .o_outstanding  (rd_outstanding)
  );

  // ===========================================================================
  // Output writers
  // ===========================================================================
  logic                  desc_wr_valid;
  logic [     TAG_W-1:0] desc_wr_tag;
  logic [AXI_ADDR_W-1:0] desc_img;
  logic [AXI_ADDR_W-1:0] desc_grid;
  logic [AXI_ADDR_W-1:0] desc_list;
  logic [LIST_CAP_W-1:0] desc_cap;
  logic                  out_idle;
  logic                  out_flush;

  assign out_flush = i_out_flush || i_soft_reset;

  // Output beats pass a skid buffer each, so every ready is a register. The
  // skids clear at the end of each flush cycle, because the pass-2 units drop
  // a stalled beat in that cycle. A beat offered after the flush waits for the
  // skid's ready, which rises in the second cycle after the flush, and stays
  // in the skid while the writers still hold the flush.
  logic       stream_rst_n;
  logic       img_valid;
  logic       img_ready;
  img_beat_t  img;
  logic       grid_valid;
  logic       grid_ready;
  grid_beat_t grid;
  logic       list_valid;
  logic       list_ready;
  list_beat_t list;

  assign stream_rst_n = i_rst_n && !out_flush;

  tdbs_skid #(
      .WIDTH($bits(img_beat_t))
  ) u_img_skid (
      .i_clk  (i_clk),
      .i_rst_n(stream_rst_n),
      .i_valid(i_img_valid),
      .o_ready(o_img_ready),
      .i_data (i_img),
      .o_valid(img_valid),
      .i_ready(img_ready),
      .o_data (img)
  );

  tdbs_skid #(
      .WIDTH($bits(grid_beat_t))
  ) u_grid_skid (
      .i_clk  (i_clk),
      .i_rst_n(stream_rst_n),
      .i_valid(i_grid_valid),
      .o_ready(o_grid_ready),
      .i_data (i_grid),
      .o_valid(grid_valid),
      .i_ready(grid_ready),
      .o_data (grid)
  );

  tdbs_skid #(
      .WIDTH($bits(list_beat_t))
  ) u_list_skid (
      .i_clk  (i_clk),
      .i_rst_n(stream_rst_n),
      .i_valid(i_list_valid),
      .o_ready(o_list_ready),
      .i_data (i_list),
      .o_valid(list_valid),
      .i_ready(list_ready),
      .o_data (list)
  );

  tdbs_dma_out u_out (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_flush         (out_flush),
      .i_desc_wr_valid (desc_wr_valid),
      .i_desc_wr_tag   (desc_wr_tag),
      .i_desc_img      (desc_img),
      .i_desc_grid     (desc_grid),
      .i_desc_list     (desc_list),
      .i_desc_cap      (desc_cap),
      .i_img_valid     (img_valid),
      .o_img_ready     (img_ready),
      .i_img           (img),
      .i_grid_valid    (grid_valid),
      .o_grid_ready    (grid_ready),
      .i_grid          (grid),
      .i_list_valid    (list_valid),
      .o_list_ready    (list_ready),
      .i_list          (list),
      .o_aw_valid      (aw_valid[WID_LIST:WID_IMAGE]),
      .i_aw_ready      (aw_ready[WID_LIST:WID_IMAGE]),
      .o_aw            (aw[WID_LIST:WID_IMAGE]),
      .o_w_valid       (w_valid[WID_LIST:WID_IMAGE]),
      .i_w_ready       (w_ready[WID_LIST:WID_IMAGE]),
      .o_w             (w[WID_LIST:WID_IMAGE]),
      .i_b_valid       (b_valid[WID_LIST:WID_IMAGE]),
      .i_b_resp        (b_resp),
      .o_out_done_valid(o_out_done_valid),
      .o_out_done_tag  (o_out_done_tag),
      .o_out_done_err  (o_out_done_err),
      .o_list_count    (o_list_count),
      .o_list_over     (o_list_over),
      .o_idle          (out_idle)
  );

  // ===========================================================================
  // Descriptor ring
  // ===========================================================================
  logic ring_idle;

  tdbs_dma_ring u_ring (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_soft_reset      (i_soft_reset),
      .i_ring_base       (i_ring_base),
      .i_claim_valid     (i_claim_valid),
      .i_claim_tag       (i_claim_tag),
      .i_claim_index     (i_claim_index),
      .o_claim_done_valid(o_claim_done_valid),
      .o_claim_done_tag  (o_claim_done_tag),
      .o_claim_status    (o_claim_status),
      .o_ar_valid        (desc_ar_valid),
      .i_ar_ready        (desc_ar_ready),
      .o_ar              (desc_ar),
      .i_r_valid         (desc_r_valid),
      .i_r               (desc_r),
      .o_desc_wr_valid   (desc_wr_valid),
      .o_desc_wr_tag     (desc_wr_tag),
      .o_desc_img        (desc_img),
      .o_desc_grid       (desc_grid),
      .o_desc_list       (desc_list),
      .o_desc_cap        (desc_cap),
      .i_rec_valid       (i_rec_valid),
      .o_rec_ready       (o_rec_ready),
      .i_rec_index       (i_rec_index),
      .i_rec             (i_rec),
      .o_rec_done_valid  (o_rec_done_valid),
      .o_rec_done_err    (o_rec_done_err),
      .o_aw_valid        (aw_valid[WID_RECORD]),
      .i_aw_ready        (aw_ready[WID_RECORD]),
      .o_aw              (aw[WID_RECORD]),
      .o_w_valid         (w_valid[WID_RECORD]),
      .i_w_ready         (w_ready[WID_RECORD]),
      .o_w               (w[WID_RECORD]),
      .i_b_valid         (b_valid[WID_RECORD]),
      .i_b_resp          (b_resp),
      .o_idle            (ring_idle)
  );

  // ===========================================================================
  // Response time-out
  // ===========================================================================
  localparam int AGE_W = 25;

  logic             outstanding;
  logic [AGE_W-1:0] now_r;
  logic             rd_expired;
  logic             wr_expired;

  assign outstanding = (wr_outstanding != '0) || (rd_outstanding != '0) || w_pending;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) now_r <= '0;
    else now_r <= now_r + 1'b1;
  end

  tdbs_dma_age #(
      .NUM_IDS(int'(RID_DESC) + 1)
  ) u_rd_age (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_soft_reset(i_soft_reset),
      .i_addr_take (o_m_axi_arvalid && i_m_axi_arready),
      .i_addr_id   (o_m_axi_arid),
      .i_resp_take (i_m_axi_rvalid && i_m_axi_rlast),
      .i_resp_id   (i_m_axi_rid),
      .i_now       (now_r),
      .i_timeout   (i_fatal_timeout),
      .o_expired   (rd_expired)
  );

  tdbs_dma_age #(
      .NUM_IDS(NUM_WR)
  ) u_wr_age (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_soft_reset(i_soft_reset),
      .i_addr_take (o_m_axi_awvalid && i_m_axi_awready),
      .i_addr_id   (o_m_axi_awid),
      .i_resp_take (i_m_axi_bvalid),
      .i_resp_id   (i_m_axi_bid),
      .i_now       (now_r),
      .i_timeout   (i_fatal_timeout),
      .o_expired   (wr_expired)
  );

  // Address and write-data channels held without ready
  logic [AGE_W-1:0] aw_wait_r;
  logic [AGE_W-1:0] ar_wait_r;
  logic [AGE_W-1:0] w_wait_r;
  logic [AGE_W-1:0] wait_limit_r;
  logic             wait_enabled_r;
  logic             stalled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_wait_r      <= '0;
      ar_wait_r      <= '0;
      w_wait_r       <= '0;
      wait_enabled_r <= 1'b0;
      stalled_r      <= 1'b0;
    end else begin
      aw_wait_r <= (o_m_axi_awvalid && !i_m_axi_awready) ? aw_wait_r + 1'b1 : '0;
      ar_wait_r <= (o_m_axi_arvalid && !i_m_axi_arready) ? ar_wait_r + 1'b1 : '0;
      w_wait_r <= (o_m_axi_wvalid && !i_m_axi_wready) ? w_wait_r + 1'b1 : '0;
      wait_enabled_r <= i_fatal_timeout != '0;
      stalled_r <= wait_enabled_r &&
          ((aw_wait_r > wait_limit_r) || (ar_wait_r > wait_limit_r) || (w_wait_r > wait_limit_r));
    end
  end

  always_ff @(posedge i_clk) begin
    wait_limit_r <= AGE_W'(i_fatal_timeout);
  end

  assign o_fatal = rd_expired || wr_expired || stalled_r;

  assign o_idle = !outstanding && out_idle && ring_idle && !cube_aw_valid && !cmw_aw_valid &&
      !cube_ar_valid && !cmr_ar_valid && !img_valid && !grid_valid && !list_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_cube_b_resp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cube_b_valid |-> !$isunknown(
      o_cube_b_resp
  ));
  a_claim_status_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_claim_done_valid |-> !$isunknown(
      o_claim_status
  ));
`endif

endmodule
