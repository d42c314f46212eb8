// =============================================================================
// tdbs_cube.sv : corner turn through DRAM
// =============================================================================

module tdbs_cube
  import tdbs_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  ctx_t     [NUM_CTX-1:0] i_ctx,
    input  logic                   i_soft_reset,
    input  logic                   i_bin_valid,
    output logic                   o_bin_ready,
    input  rbin_t                  i_bin,
    output logic                   o_wr_aw_valid,
    input  logic                   i_wr_aw_ready,
    output dma_aw_t                o_wr_aw,
    output logic                   o_wr_w_valid,
    input  logic                   i_wr_w_ready,
    output dma_w_t                 o_wr_w,
    input  logic                   i_wr_b_valid,
    input  logic     [        1:0] i_wr_b_resp,
    output logic                   o_cube_done_valid,
    output logic     [  TAG_W-1:0] o_cube_done_tag,
    output logic                   o_cube_done_err,
    input  logic                   i_p1_start_valid,
    input  logic     [  TAG_W-1:0] i_p1_start_tag,
    input  logic                   i_p1_flush,
    output logic                   o_rd_ar_valid,
    input  logic                   i_rd_ar_ready,
    output dma_ar_t                o_rd_ar,
    input  logic                   i_rd_r_valid,
    input  dma_r_t                 i_rd_r,
    output logic                   o_col_valid,
    input  logic                   i_col_ready,
    output col_smp_t               o_col,
    output logic                   o_rd_done_valid,
    output logic     [  TAG_W-1:0] o_rd_done_tag,
    output logic                   o_rd_done_err,
    output logic                   o_rd_idle
);

  localparam int unsigned PAIR_W = $clog2(MAX_PAIRS);

  // ===========================================================================
  // Writer
  // ===========================================================================
  logic              map_buf;
  logic [PAIR_W-1:0] map_pair;
  logic [MAX_TX-1:0] map_written;

  tdbs_cube_wr u_wr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx            (i_ctx),
      .i_soft_reset     (i_soft_reset),
      .i_bin_valid      (i_bin_valid),
      .o_bin_ready      (o_bin_ready),
      .i_bin            (i_bin),
      .o_wr_aw_valid    (o_wr_aw_valid),
      .i_wr_aw_ready    (i_wr_aw_ready),
      .o_wr_aw          (o_wr_aw),
      .o_wr_w_valid     (o_wr_w_valid),
      .i_wr_w_ready     (i_wr_w_ready),
      .o_wr_w           (o_wr_w),
      .i_wr_b_valid     (i_wr_b_valid),
      .i_wr_b_resp      (i_wr_b_resp),
      .o_cube_done_valid(o_cube_done_valid),
      .o_cube_done_tag  (o_cube_done_tag),
      .o_cube_done_err  (o_cube_done_err),
      .i_map_buf        (map_buf),
      .i_map_pair       (map_pair),
      .o_map_written    (map_written)
  );

  // ===========================================================================
  // Reader
  // ===========================================================================
  tdbs_cube_rd u_rd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx           (i_ctx),
      .i_soft_reset    (i_soft_reset),
      .i_p1_start_valid(i_p1_start_valid),
      .i_p1_start_tag  (i_p1_start_tag),
      .i_p1_flush      (i_p1_flush),
      .o_rd_ar_valid   (o_rd_ar_valid),
      .i_rd_ar_ready   (i_rd_ar_ready),
      .o_rd_ar         (o_rd_ar),
      .i_rd_r_valid    (i_rd_r_valid),
      .i_rd_r          (i_rd_r),
      .o_col_valid     (o_col_valid),
      .i_col_ready     (i_col_ready),
      .o_col           (o_col),
      .o_rd_done_valid (o_rd_done_valid),
      .o_rd_done_tag   (o_rd_done_tag),
      .o_rd_done_err   (o_rd_done_err),
      .o_rd_idle       (o_rd_idle),
      .o_map_buf       (map_buf),
      .o_map_pair      (map_pair),
      .i_map_written   (map_written)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_bin_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_bin_valid && !o_bin_ready && !i_soft_reset |=> i_bin_valid && $stable(
      i_bin
  ));

  a_no_start_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_p1_flush || i_soft_reset |-> !i_p1_start_valid);

  a_done_tags_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cube_done_valid |-> !$isunknown(
      o_cube_done_tag
  ) && !$isunknown(
      o_cube_done_err
  ));
`endif

endmodule
