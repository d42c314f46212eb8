// =============================================================================
// tb_ego.sv : flat-port harness around tdbs_ego for cocotb
// =============================================================================

module tb_ego
  import tdbs_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic [      15:0] i_mount_x,
    input  logic [      15:0] i_mount_y,
    input  logic [      15:0] i_mount_yaw,
    input  logic [      31:0] i_can_max_age,
    input  logic [      31:0] i_seq,
    input  logic [       1:0] i_n_tx,
    input  logic [       3:0] i_log2_nd,
    input  logic [      23:0] i_vel_span,
    input  logic [      15:0] i_ego_gate,
    input  logic              i_soft_reset,
    input  logic              i_flush,
    input  logic              i_det_valid,
    output logic              o_det_ready,
    input  logic [ BIN_W-1:0] i_det_range,
    input  logic [ DOP_W-1:0] i_det_dop,
    input  logic [      31:0] i_det_word,
    input  logic              i_start,
    input  logic [ TAG_W-1:0] i_start_tag,
    input  logic [TIME_W-1:0] i_time,
    input  logic [      31:0] i_can_speed,
    input  logic [TIME_W-1:0] i_can_speed_ts,
    input  logic [      31:0] i_can_yaw,
    input  logic [TIME_W-1:0] i_can_yaw_ts,
    output logic              o_ego_valid,
    output logic [ TAG_W-1:0] o_ego_tag,
    output logic [      23:0] o_ego_vx,
    output logic [      23:0] o_ego_vy,
    output logic [      23:0] o_ego_speed,
    output logic [      15:0] o_ego_heading,
    output logic [      15:0] o_ego_health,
    output logic [      23:0] o_ego_yaw,
    output logic              o_ego_good,
    output logic              o_ego_in_range,
    output logic [       1:0] o_ego_pose_src,
    output logic [      23:0] o_ego_pose_speed,
    output logic [      15:0] o_ego_pose_heading,
    output logic [      23:0] o_ego_pose_yaw,
    output logic              o_idle
);

  ctx_t [NUM_CTX-1:0] ctx;
  det_t               det;
  ego_t               ego;

  always_comb begin
    for (int tag = 0; tag < NUM_CTX; tag++) begin
      ctx[tag]                 = '0;
      ctx[tag].valid           = 1'b1;
      ctx[tag].cfg.mount_x     = i_mount_x;
      ctx[tag].cfg.mount_y     = i_mount_y;
      ctx[tag].cfg.mount_yaw   = i_mount_yaw;
      ctx[tag].cfg.can_max_age = i_can_max_age;
      ctx[tag].cfg.n_tx        = i_n_tx;
      ctx[tag].cfg.vel_span    = i_vel_span;
      ctx[tag].cfg.ego_gate    = i_ego_gate;
      ctx[tag].log2_nd         = i_log2_nd;
      ctx[tag].seq             = i_seq;
    end
    det           = '0;
    det.range_bin = i_det_range;
    det.dop       = i_det_dop;
    det.word      = cell_t'(i_det_word);
  end

  tdbs_ego u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx            (ctx),
      .i_soft_reset     (i_soft_reset),
      .i_flush          (i_flush),
      .i_det_valid      (i_det_valid),
      .o_det_ready      (o_det_ready),
      .i_det            (det),
      .i_ego_start_valid(i_start),
      .i_ego_start_tag  (i_start_tag),
      .i_ego_time       (i_time),
      .i_can_speed      (i_can_speed),
      .i_can_speed_ts   (i_can_speed_ts),
      .i_can_yaw        (i_can_yaw),
      .i_can_yaw_ts     (i_can_yaw_ts),
      .o_ego_valid      (o_ego_valid),
      .o_ego            (ego),
      .o_idle           (o_idle)
  );

  assign o_ego_tag          = ego.tag;
  assign o_ego_vx           = ego.vx;
  assign o_ego_vy           = ego.vy;
  assign o_ego_speed        = ego.speed;
  assign o_ego_heading      = ego.heading;
  assign o_ego_health       = ego.health;
  assign o_ego_yaw          = ego.yaw;
  assign o_ego_good         = ego.good;
  assign o_ego_in_range     = ego.in_range;
  assign o_ego_pose_src     = ego.pose_src;
  assign o_ego_pose_speed   = ego.pose_speed;
  assign o_ego_pose_heading = ego.pose_heading;
  assign o_ego_pose_yaw     = ego.pose_yaw;

endmodule
