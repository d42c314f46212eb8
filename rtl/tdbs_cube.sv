// =============================================================================
// tdbs_cube.sv : corner turn through DRAM
// =============================================================================

module tdbs_cube
  import tdbs_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  ctx_t [NUM_CTX-1:0] i_ctx,
    input  logic               i_soft_reset,
    input  logic               i_bin_valid,
    output logic               o_bin_ready,
    input  rbin_t              i_bin,
    output logic               o_wr_aw_valid,
    input  logic               i_wr_aw_ready,
    output dma_aw_t            o_wr_aw,
    output logic               o_wr_w_valid,
    input  logic               i_wr_w_ready,
    output dma_w_t             o_wr_w,
    input  logic               i_wr_b_valid,
    input  logic [1:0]         i_wr_b_resp,
    output logic               o_cube_done_valid,
    output logic [TAG_W-1:0]   o_cube_done_tag,
    output logic               o_cube_done_err,
    input  logic               i_p1_start_valid,
    input  logic [TAG_W-1:0]   i_p1_start_tag,
    input  logic               i_p1_flush,
    output logic               o_rd_ar_valid,
    input  logic               i_rd_ar_ready,
    output dma_ar_t            o_rd_ar,
    input  logic               i_rd_r_valid,
    input  dma_r_t             i_rd_r,
    output logic               o_col_valid,
    input  logic               i_col_ready,
    output col_smp_t           o_col,
    output logic               o_rd_done_valid,
    output logic [TAG_W-1:0]   o_rd_done_tag,
    output logic               o_rd_done_err,
    output logic               o_rd_idle
);

  // placeholder body, replaced by the unit owner
  assign o_bin_ready = '0;
  assign o_wr_aw_valid = '0;
  assign o_wr_aw = '0;
  assign o_wr_w_valid = '0;
  assign o_wr_w = '0;
  assign o_cube_done_valid = '0;
  assign o_cube_done_tag = '0;
  assign o_cube_done_err = '0;
  assign o_rd_ar_valid = '0;
  assign o_rd_ar = '0;
  assign o_col_valid = '0;
  assign o_col = '0;
  assign o_rd_done_valid = '0;
  assign o_rd_done_tag = '0;
  assign o_rd_done_err = '0;
  assign o_rd_idle = '0;

endmodule
