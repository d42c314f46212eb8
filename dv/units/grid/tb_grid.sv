// =============================================================================
// tb_grid.sv : flat-port harness around tdbs_grid for cocotb
// =============================================================================

module tb_grid
  import tdbs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // frame configuration in context entry i_cfg_tag, other entries scrambled
    input logic [TAG_W-1:0] i_cfg_tag,
    input logic [     15:0] i_mount_x,
    input logic [     15:0] i_mount_y,
    input logic [     15:0] i_mount_yaw,
    input logic [     15:0] i_grid_decay,
    input logic [     15:0] i_range_bin,

    // pose velocity of the ego result
    input logic [ 1:0] i_ego_pose_src,
    input logic [23:0] i_ego_pose_speed,
    input logic [15:0] i_ego_pose_heading,
    input logic [23:0] i_ego_pose_yaw,

    input logic              i_soft_reset,
    input logic              i_flush,
    input logic              i_start,
    input logic [ TAG_W-1:0] i_start_tag,
    input logic              i_grid_restart,
    input logic [TIME_W-1:0] i_frame_time,

    input  logic             i_pt_valid,
    output logic             o_pt_ready,
    input  logic [TAG_W-1:0] i_pt_tag,
    input  logic [BIN_W-1:0] i_pt_range,
    input  logic [     15:0] i_pt_azimuth,
    input  logic [     15:0] i_pt_power,
    input  logic             i_pt_last,

    output logic                  o_grid_valid,
    input  logic                  i_grid_ready,
    output logic [     TAG_W-1:0] o_grid_tag,
    output logic [           7:0] o_grid_row,
    output logic                  o_grid_last,
    output logic [AXI_DATA_W-1:0] o_grid_data,

    output logic             o_done_valid,
    output logic [TAG_W-1:0] o_done_tag,
    output logic             o_idle
);

  ctx_t       [NUM_CTX-1:0] ctx;
  ego_t                     ego;
  polar_t                   pt;
  grid_beat_t               beat;

  always_comb begin
    for (int t = 0; t < NUM_CTX; t++) begin
      ctx[t]       = '0;
      ctx[t].valid = 1'b1;
      if (TAG_W'(t) != i_cfg_tag) begin
        ctx[t].cfg.mount_x    = ~i_mount_x;
        ctx[t].cfg.mount_y    = i_mount_y ^ 16'h0F0F;
        ctx[t].cfg.mount_yaw  = ~i_mount_yaw;
        ctx[t].cfg.grid_decay = ~i_grid_decay;
        ctx[t].cfg.range_bin  = i_range_bin ^ 16'h00F0;
      end else begin
        ctx[t].cfg.mount_x    = i_mount_x;
        ctx[t].cfg.mount_y    = i_mount_y;
        ctx[t].cfg.mount_yaw  = i_mount_yaw;
        ctx[t].cfg.grid_decay = i_grid_decay;
        ctx[t].cfg.range_bin  = i_range_bin;
      end
    end

    // the result velocity is junk, because only the pose velocity moves the grid
    ego              = '0;
    ego.pose_src     = pose_src_e'(i_ego_pose_src);
    ego.pose_speed   = i_ego_pose_speed;
    ego.pose_heading = i_ego_pose_heading;
    ego.pose_yaw     = i_ego_pose_yaw;
    ego.speed        = 24'h3C3C3C;
    ego.heading      = 16'hC3C3;
    ego.yaw          = 24'h0F0F0F;
    ego.good         = 1'b1;
    ego.vx           = 24'h5A5A5A;
    ego.vy           = 24'hA5A5A5;

    pt               = '0;
    pt.tag           = i_pt_tag;
    pt.range_bin     = i_pt_range;
    pt.azimuth       = i_pt_azimuth;
    pt.power         = i_pt_power;
    pt.last          = i_pt_last;
  end

  tdbs_grid u_grid (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx            (ctx),
      .i_soft_reset     (i_soft_reset),
      .i_flush          (i_flush),
      .i_p2_start_valid (i_start),
      .i_p2_start_tag   (i_start_tag),
      .i_grid_restart   (i_grid_restart),
      .i_ego            (ego),
      .i_frame_time     (i_frame_time),
      .i_pt_valid       (i_pt_valid),
      .o_pt_ready       (o_pt_ready),
      .i_pt             (pt),
      .o_grid_valid     (o_grid_valid),
      .i_grid_ready     (i_grid_ready),
      .o_grid           (beat),
      .o_grid_done_valid(o_done_valid),
      .o_grid_done_tag  (o_done_tag),
      .o_idle           (o_idle)
  );

  assign o_grid_tag  = beat.tag;
  assign o_grid_row  = beat.row;
  assign o_grid_last = beat.last;
  assign o_grid_data = beat.data;

endmodule
