// =============================================================================
// tdbs_dbf.sv : calibration, motion correction and beamforming
// =============================================================================

module tdbs_dbf
  import tdbs_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  ctx_t [NUM_CTX-1:0] i_ctx,
    input  logic               i_soft_reset,
    input  logic               i_flush,
    input  logic               i_tbl_wr_valid,
    input  tbl_wr_t            i_tbl_wr,
    input  logic               i_tbl_refresh_valid,
    input  logic               i_tbl_refresh_bank,
    output logic               o_tbl_refresh_busy,
    input  logic               i_dop_valid,
    output logic               o_dop_ready,
    input  dop_smp_t           i_dop,
    input  logic               i_dec_valid,
    output logic               o_dec_ready,
    input  cfar_dec_t          i_dec,
    output logic               o_cm_aw_valid,
    input  logic               i_cm_aw_ready,
    output dma_aw_t            o_cm_aw,
    output logic               o_cm_w_valid,
    input  logic               i_cm_w_ready,
    output dma_w_t             o_cm_w,
    input  logic               i_cm_b_valid,
    input  logic [1:0]         i_cm_b_resp,
    output logic               o_det_valid,
    input  logic               i_det_ready,
    output det_t               o_det,
    output logic               o_p1_done_valid,
    output logic [TAG_W-1:0]   o_p1_done_tag,
    output logic               o_p1_done_err,
    output logic               o_idle
);

  // placeholder body, replaced by the unit owner
  assign o_tbl_refresh_busy = '0;
  assign o_dop_ready = '0;
  assign o_dec_ready = '0;
  assign o_cm_aw_valid = '0;
  assign o_cm_aw = '0;
  assign o_cm_w_valid = '0;
  assign o_cm_w = '0;
  assign o_det_valid = '0;
  assign o_det = '0;
  assign o_p1_done_valid = '0;
  assign o_p1_done_tag = '0;
  assign o_p1_done_err = '0;
  assign o_idle = '0;

endmodule
