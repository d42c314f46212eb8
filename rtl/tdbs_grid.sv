// =============================================================================
// tdbs_grid.sv : world-aligned scrolling grid
// =============================================================================

module tdbs_grid
  import tdbs_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  ctx_t [NUM_CTX-1:0] i_ctx,
    input  logic               i_soft_reset,
    input  logic               i_flush,
    input  logic               i_p2_start_valid,
    input  logic [TAG_W-1:0]   i_p2_start_tag,
    input  logic               i_grid_restart,
    input  ego_t               i_ego,
    input  logic [TIME_W-1:0]  i_frame_time,
    input  logic               i_pt_valid,
    output logic               o_pt_ready,
    input  polar_t             i_pt,
    output logic               o_grid_valid,
    input  logic               i_grid_ready,
    output grid_beat_t         o_grid,
    output logic               o_grid_done_valid,
    output logic [TAG_W-1:0]   o_grid_done_tag,
    output logic               o_idle
);

  // placeholder body, replaced by the unit owner
  assign o_pt_ready = '0;
  assign o_grid_valid = '0;
  assign o_grid = '0;
  assign o_grid_done_valid = '0;
  assign o_grid_done_tag = '0;
  assign o_idle = '0;

endmodule
