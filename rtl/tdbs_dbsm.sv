// =============================================================================
// tdbs_dbsm.sv : pass-2 DBS mapper
// =============================================================================

module tdbs_dbsm
  import tdbs_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  ctx_t [NUM_CTX-1:0] i_ctx,
    input  logic               i_soft_reset,
    input  logic               i_flush,
    input  logic               i_p2_start_valid,
    input  logic [TAG_W-1:0]   i_p2_start_tag,
    input  ego_t               i_ego,
    output logic               o_cm_ar_valid,
    input  logic               i_cm_ar_ready,
    output dma_ar_t            o_cm_ar,
    input  logic               i_cm_r_valid,
    input  dma_r_t             i_cm_r,
    output logic               o_img_valid,
    input  logic               i_img_ready,
    output img_beat_t          o_img,
    output logic               o_list_valid,
    input  logic               i_list_ready,
    output list_beat_t         o_list,
    output logic               o_pt_valid,
    input  logic               i_pt_ready,
    output polar_t             o_pt,
    output logic               o_p2_done_valid,
    output logic [TAG_W-1:0]   o_p2_done_tag,
    output p2_stat_t           o_p2_stat,
    output logic               o_p2_done_err,
    output logic               o_idle
);

  // placeholder body, replaced by the unit owner
  assign o_cm_ar_valid = '0;
  assign o_cm_ar = '0;
  assign o_img_valid = '0;
  assign o_img = '0;
  assign o_list_valid = '0;
  assign o_list = '0;
  assign o_pt_valid = '0;
  assign o_pt = '0;
  assign o_p2_done_valid = '0;
  assign o_p2_done_tag = '0;
  assign o_p2_stat = '0;
  assign o_p2_done_err = '0;
  assign o_idle = '0;

endmodule
