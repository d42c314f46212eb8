// =============================================================================
// tb_dbsm.sv : flat-port harness around tdbs_dbsm for cocotb
// =============================================================================

module tb_dbsm
  import tdbs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // frame configuration, copied into every context entry
    input logic [           1:0] i_n_tx,
    input logic [   LOG2N_W-1:0] i_log2_nr,
    input logic [   LOG2N_W-1:0] i_log2_nd,
    input logic [AXI_ADDR_W-1:0] i_cmap_base,
    input logic [          15:0] i_vtol,
    input logic [          15:0] i_atol,
    input logic [          15:0] i_xtol,
    input logic [          23:0] i_vel_span,
    input logic [     SEQ_W-1:0] i_seq,

    // ego result
    input logic [23:0] i_ego_vx,
    input logic [23:0] i_ego_vy,
    input logic [23:0] i_ego_speed,
    input logic [15:0] i_ego_heading,
    input logic        i_ego_good,
    input logic        i_ego_in_range,

    input logic             i_soft_reset,
    input logic             i_flush,
    input logic             i_start,
    input logic [TAG_W-1:0] i_start_tag,

    output logic                  o_ar_valid,
    input  logic                  i_ar_ready,
    output logic [AXI_ADDR_W-1:0] o_ar_addr,
    output logic [BEAT_LEN_W-1:0] o_ar_len,
    input  logic                  i_r_valid,
    input  logic [AXI_DATA_W-1:0] i_r_data,
    input  logic                  i_r_err,

    output logic                  o_img_valid,
    input  logic                  i_img_ready,
    output logic [     TAG_W-1:0] o_img_tag,
    output logic [     BIN_W-1:0] o_img_row,
    output logic                  o_img_last,
    output logic [AXI_DATA_W-1:0] o_img_data,

    output logic                  o_list_valid,
    input  logic                  i_list_ready,
    output logic [     TAG_W-1:0] o_list_tag,
    output logic                  o_list_entry,
    output logic                  o_list_last,
    output logic [AXI_DATA_W-1:0] o_list_data,

    output logic             o_pt_valid,
    input  logic             i_pt_ready,
    output logic [TAG_W-1:0] o_pt_tag,
    output logic [BIN_W-1:0] o_pt_range,
    output logic [     15:0] o_pt_azimuth,
    output logic [LOG_W-1:0] o_pt_power,
    output logic             o_pt_last,

    output logic             o_done_valid,
    output logic [TAG_W-1:0] o_done_tag,
    output logic             o_done_err,
    output logic [     15:0] o_done_list_count,
    output logic [     15:0] o_done_dbs_cells,
    output logic             o_idle
);

  ctx_t       [NUM_CTX-1:0] ctx;
  ego_t                     ego;
  dma_ar_t                  ar;
  dma_r_t                   r;
  img_beat_t                img;
  list_beat_t               list;
  polar_t                   pt;
  p2_stat_t                 stat;
  logic       [  TAG_W-1:0] unused_stat_tag;
  logic       [       15:0] unused_list_over;
  logic       [        3:0] unused_slot;

  always_comb begin
    for (int tag = 0; tag < NUM_CTX; tag++) begin
      ctx[tag]               = '0;
      ctx[tag].valid         = 1'b1;
      ctx[tag].cfg.n_tx      = i_n_tx;
      ctx[tag].cfg.cmap_base = i_cmap_base;
      ctx[tag].cfg.dbs_vtol  = i_vtol;
      ctx[tag].cfg.dbs_atol  = i_atol;
      ctx[tag].cfg.dbs_xtol  = i_xtol;
      ctx[tag].cfg.vel_span  = i_vel_span;
      ctx[tag].log2_nr       = i_log2_nr;
      ctx[tag].log2_nd       = i_log2_nd;
      ctx[tag].seq           = i_seq;
    end
    ego          = '0;
    ego.vx       = i_ego_vx;
    ego.vy       = i_ego_vy;
    ego.speed    = i_ego_speed;
    ego.heading  = i_ego_heading;
    ego.good     = i_ego_good;
    ego.in_range = i_ego_in_range;
    r            = '0;
    r.data       = i_r_data;
    r.err        = i_r_err;
  end

  tdbs_dbsm u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx           (ctx),
      .i_soft_reset    (i_soft_reset),
      .i_flush         (i_flush),
      .i_p2_start_valid(i_start),
      .i_p2_start_tag  (i_start_tag),
      .i_ego           (ego),
      .o_cm_ar_valid   (o_ar_valid),
      .i_cm_ar_ready   (i_ar_ready),
      .o_cm_ar         (ar),
      .i_cm_r_valid    (i_r_valid),
      .i_cm_r          (r),
      .o_img_valid     (o_img_valid),
      .i_img_ready     (i_img_ready),
      .o_img           (img),
      .o_list_valid    (o_list_valid),
      .i_list_ready    (i_list_ready),
      .o_list          (list),
      .o_pt_valid      (o_pt_valid),
      .i_pt_ready      (i_pt_ready),
      .o_pt            (pt),
      .o_p2_done_valid (o_done_valid),
      .o_p2_done_tag   (o_done_tag),
      .o_p2_stat       (stat),
      .o_p2_done_err   (o_done_err),
      .o_idle          (o_idle)
  );

  assign o_ar_addr         = ar.addr;
  assign o_ar_len          = ar.len;
  assign unused_slot       = ar.slot;
  assign o_img_tag         = img.tag;
  assign o_img_row         = img.row;
  assign o_img_last        = img.last;
  assign o_img_data        = img.data;
  assign o_list_tag        = list.tag;
  assign o_list_entry      = list.entry;
  assign o_list_last       = list.last;
  assign o_list_data       = list.data;
  assign o_pt_tag          = pt.tag;
  assign o_pt_range        = pt.range_bin;
  assign o_pt_azimuth      = pt.azimuth;
  assign o_pt_power        = pt.power;
  assign o_pt_last         = pt.last;
  assign o_done_list_count = stat.list_count;
  assign o_done_dbs_cells  = stat.dbs_cells;
  assign unused_stat_tag   = stat.tag;
  assign unused_list_over  = stat.list_over;

endmodule
