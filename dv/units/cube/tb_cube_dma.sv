// =============================================================================
// tb_cube_dma.sv : tdbs_cube behind tdbs_dma, same ports as tb_cube
// =============================================================================

module tb_cube_dma
  import tdbs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // contexts, one field of every tag packed side by side
    input logic [      NUM_CTX*NL_W-1:0] i_ctx_loops,
    input logic [     NUM_CTX*NTX_W-1:0] i_ctx_ntx,
    input logic [      NUM_CTX*NS_W-1:0] i_ctx_samples,
    input logic [   NUM_CTX*LOG2N_W-1:0] i_ctx_log2_nr,
    input logic [   NUM_CTX*LOG2N_W-1:0] i_ctx_log2_nd,
    input logic [           NUM_CTX-1:0] i_ctx_buf,
    input logic [NUM_CTX*AXI_ADDR_W-1:0] i_ctx_base0,
    input logic [NUM_CTX*AXI_ADDR_W-1:0] i_ctx_base1,

    // {soft_reset, flush, start_tag, start, col_ready, ar_ready, w_ready, aw_ready, b_resp, b_valid}
    input logic [11:0] i_control,

    // {valid, sample, drop, last, bin, rx, tx, loop, tag, kind}
    input logic [59:0] i_bin_word,

    // {valid, err, last, slot, data}
    input logic [134:0] i_r_word,

    // {rd_idle, rd_done, cube_done, col_valid, ar_valid, w_valid, aw_valid, bin_ready}
    output logic [7:0] o_status,

    output logic [AXI_ADDR_W-1:0] o_aw_addr,
    output logic [BEAT_LEN_W-1:0] o_aw_len,
    output logic [AXI_DATA_W-1:0] o_w_data,
    output logic [AXI_STRB_W-1:0] o_w_strb,
    output logic                  o_w_last,
    output logic [     TAG_W-1:0] o_cube_done_tag,
    output logic                  o_cube_done_err,
    output logic [AXI_ADDR_W-1:0] o_ar_addr,
    output logic [BEAT_LEN_W-1:0] o_ar_len,
    output logic [           3:0] o_ar_slot,
    output logic [     TAG_W-1:0] o_rd_done_tag,
    output logic                  o_rd_done_err,

    // {tag, col, loop, rsub, ch, first, last, lane1, lane0}
    output logic [87:0] o_col_word
);

  logic soft_reset;
  logic p1_flush;
  logic [TAG_W-1:0] p1_start_tag;
  logic p1_start_valid;
  logic col_ready;
  logic ar_ready;
  logic w_ready;
  logic aw_ready;
  logic [1:0] b_resp;
  logic b_valid;
  logic bin_valid;
  logic bin_ready;
  logic r_valid;
  logic aw_valid;
  logic w_valid;
  logic ar_valid;
  logic col_valid;
  logic cube_done_valid;
  logic rd_done_valid;
  logic rd_idle;

  assign {soft_reset, p1_flush, p1_start_tag, p1_start_valid, col_ready, ar_ready, w_ready,
          aw_ready, b_resp, b_valid} = i_control;
  assign bin_valid = i_bin_word[59];
  assign r_valid = i_r_word[134];
  assign o_status = {
    rd_idle, rd_done_valid, cube_done_valid, col_valid, ar_valid, w_valid, aw_valid, bin_ready
  };

  ctx_t     [  NUM_CTX-1:0] ctx;

  // AXI4 master of the DMA
  logic                     m_awvalid;
  logic     [ AXI_ID_W-1:0] m_awid;
  logic     [AXI_LEN_W-1:0] m_awlen;
  logic     [          2:0] m_awsize;
  logic     [          1:0] m_awburst;
  logic     [          3:0] m_awcache;
  logic     [          2:0] m_awprot;
  logic                     m_awlock;
  logic                     m_wvalid;
  logic                     m_bready;
  logic                     m_arvalid;
  logic     [ AXI_ID_W-1:0] m_arid;
  logic     [AXI_LEN_W-1:0] m_arlen;
  logic     [          2:0] m_arsize;
  logic     [          1:0] m_arburst;
  logic     [          3:0] m_arcache;
  logic     [          2:0] m_arprot;
  logic                     m_arlock;
  logic                     m_rready;

  // cube client of the DMA
  logic                     cube_aw_valid;
  logic                     cube_aw_ready;
  dma_aw_t                  cube_aw;
  logic                     cube_w_valid;
  logic                     cube_w_ready;
  dma_w_t                   cube_w;
  logic                     cube_b_valid;
  logic     [          1:0] cube_b_resp;
  logic                     cube_ar_valid;
  logic                     cube_ar_ready;
  dma_ar_t                  cube_ar;
  logic                     cube_r_valid;
  dma_r_t                   cube_r;
  rbin_t                    bin;
  col_smp_t                 col;

  for (genvar i = 0; i < NUM_CTX; i++) begin : g_ctx
    always_comb begin
      ctx[i]                = '0;
      ctx[i].valid          = 1'b1;
      ctx[i].cfg.n_samples  = i_ctx_samples[i*NS_W+:NS_W];
      ctx[i].cfg.n_loops    = i_ctx_loops[i*NL_W+:NL_W];
      ctx[i].cfg.n_tx       = i_ctx_ntx[i*NTX_W+:NTX_W];
      ctx[i].cfg.cube_base0 = i_ctx_base0[i*AXI_ADDR_W+:AXI_ADDR_W];
      ctx[i].cfg.cube_base1 = i_ctx_base1[i*AXI_ADDR_W+:AXI_ADDR_W];
      ctx[i].log2_nr        = i_ctx_log2_nr[i*LOG2N_W+:LOG2N_W];
      ctx[i].log2_nd        = i_ctx_log2_nd[i*LOG2N_W+:LOG2N_W];
      ctx[i].cube_buf       = i_ctx_buf[i];
    end
  end

  always_comb begin
    bin.kind   = tok_e'(i_bin_word[1:0]);
    bin.tag    = i_bin_word[3:2];
    bin.loop   = i_bin_word[11:4];
    bin.tx     = i_bin_word[13:12];
    bin.rx     = i_bin_word[15:14];
    bin.bin    = i_bin_word[24:16];
    bin.last   = i_bin_word[25];
    bin.drop   = i_bin_word[26];
    bin.sample = i_bin_word[58:27];
  end

  // Attributes other than INCR bursts of 16-byte beats on the cube IDs show as a bad length
  assign aw_valid = m_awvalid;
  assign w_valid = m_wvalid;
  assign ar_valid = m_arvalid;
  assign o_aw_len  = (m_awid == AXI_ID_W'(WID_CUBE) && m_awsize == 3'd4 && m_awburst == 2'b01 &&
                      m_awlen[7:4] == '0) ? m_awlen[3:0] : '0;
  assign o_ar_len  = (m_arid[4] == 1'b0 && m_arsize == 3'd4 && m_arburst == 2'b01 &&
                      m_arlen[7:4] == '0) ? m_arlen[3:0] : '0;
  assign o_ar_slot = m_arid[3:0];

  assign o_col_word = {
    col.tag, col.col, col.loop, col.rsub, col.ch, col.first, col.last, col.lane[1], col.lane[0]
  };

  tdbs_cube u_dut (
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
      .o_cube_done_tag  (o_cube_done_tag),
      .o_cube_done_err  (o_cube_done_err),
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
      .o_rd_done_tag    (o_rd_done_tag),
      .o_rd_done_err    (o_rd_done_err),
      .o_rd_idle        (rd_idle)
  );

  tdbs_dma u_dma (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_soft_reset      (soft_reset),
      .i_fatal_timeout   ('0),
      .o_m_axi_awvalid   (m_awvalid),
      .i_m_axi_awready   (aw_ready),
      .o_m_axi_awid      (m_awid),
      .o_m_axi_awaddr    (o_aw_addr),
      .o_m_axi_awlen     (m_awlen),
      .o_m_axi_awsize    (m_awsize),
      .o_m_axi_awburst   (m_awburst),
      .o_m_axi_awcache   (m_awcache),
      .o_m_axi_awprot    (m_awprot),
      .o_m_axi_awlock    (m_awlock),
      .o_m_axi_wvalid    (m_wvalid),
      .i_m_axi_wready    (w_ready),
      .o_m_axi_wdata     (o_w_data),
      .o_m_axi_wstrb     (o_w_strb),
      .o_m_axi_wlast     (o_w_last),
      .i_m_axi_bvalid    (b_valid),
      .o_m_axi_bready    (m_bready),
      .i_m_axi_bid       (AXI_ID_W'(WID_CUBE)),
      .i_m_axi_bresp     (b_resp),
      .o_m_axi_arvalid   (m_arvalid),
      .i_m_axi_arready   (ar_ready),
      .o_m_axi_arid      (m_arid),
      .o_m_axi_araddr    (o_ar_addr),
      .o_m_axi_arlen     (m_arlen),
      .o_m_axi_arsize    (m_arsize),
      .o_m_axi_arburst   (m_arburst),
      .o_m_axi_arcache   (m_arcache),
      .o_m_axi_arprot    (m_arprot),
      .o_m_axi_arlock    (m_arlock),
      .i_m_axi_rvalid    (r_valid),
      .o_m_axi_rready    (m_rready),
      .i_m_axi_rid       ({1'b0, i_r_word[131:128]}),
      .i_m_axi_rdata     (i_r_word[127:0]),
      .i_m_axi_rresp     (i_r_word[133] ? RESP_SLVERR : RESP_OKAY),
      .i_m_axi_rlast     (i_r_word[132]),
      .i_cube_aw_valid   (cube_aw_valid),
      .o_cube_aw_ready   (cube_aw_ready),
      .i_cube_aw         (cube_aw),
      .i_cube_w_valid    (cube_w_valid),
      .o_cube_w_ready    (cube_w_ready),
      .i_cube_w          (cube_w),
      .o_cube_b_valid    (cube_b_valid),
      .o_cube_b_resp     (cube_b_resp),
      .i_cmw_aw_valid    (1'b0),
      .o_cmw_aw_ready    (),
      .i_cmw_aw          ('0),
      .i_cmw_w_valid     (1'b0),
      .o_cmw_w_ready     (),
      .i_cmw_w           ('0),
      .o_cmw_b_valid     (),
      .o_cmw_b_resp      (),
      .i_cube_ar_valid   (cube_ar_valid),
      .o_cube_ar_ready   (cube_ar_ready),
      .i_cube_ar         (cube_ar),
      .o_cube_r_valid    (cube_r_valid),
      .o_cube_r          (cube_r),
      .i_cmr_ar_valid    (1'b0),
      .o_cmr_ar_ready    (),
      .i_cmr_ar          ('0),
      .o_cmr_r_valid     (),
      .o_cmr_r           (),
      .i_img_valid       (1'b0),
      .o_img_ready       (),
      .i_img             ('0),
      .i_grid_valid      (1'b0),
      .o_grid_ready      (),
      .i_grid            ('0),
      .i_list_valid      (1'b0),
      .o_list_ready      (),
      .i_list            ('0),
      .i_out_flush       (1'b0),
      .i_ring_base       ('0),
      .i_claim_valid     (1'b0),
      .i_claim_tag       ('0),
      .i_claim_index     ('0),
      .o_claim_done_valid(),
      .o_claim_done_tag  (),
      .o_claim_status    (),
      .i_rec_valid       (1'b0),
      .o_rec_ready       (),
      .i_rec_index       ('0),
      .i_rec             ('0),
      .o_rec_done_valid  (),
      .o_rec_done_err    (),
      .o_out_done_valid  (),
      .o_out_done_tag    (),
      .o_out_done_err    (),
      .o_list_count      (),
      .o_list_over       (),
      .o_fatal           (),
      .o_idle            ()
  );

  // The master must take every response at once outside reset
  always_ff @(posedge i_clk) begin
    if (i_rst_n && !(m_bready && m_rready)) begin
      $error("tb_cube_dma: bready or rready low outside reset");
    end
  end

  logic unused_attributes;
  assign unused_attributes = ^{m_awcache, m_awprot, m_awlock, m_arcache, m_arprot, m_arlock};

endmodule
