// =============================================================================
// tdbs_ego.sv : sensor velocity estimator
// =============================================================================

module tdbs_ego
  import tdbs_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  ctx_t [NUM_CTX-1:0] i_ctx,
    input  logic               i_soft_reset,
    input  logic               i_flush,
    input  logic               i_det_valid,
    output logic               o_det_ready,
    input  det_t               i_det,
    input  logic               i_ego_start_valid,
    input  logic [TAG_W-1:0]   i_ego_start_tag,
    input  logic [TIME_W-1:0]  i_ego_time,
    input  logic [31:0]        i_can_speed,
    input  logic [TIME_W-1:0]  i_can_speed_ts,
    input  logic [31:0]        i_can_yaw,
    input  logic [TIME_W-1:0]  i_can_yaw_ts,
    output logic               o_ego_valid,
    output ego_t               o_ego,
    output logic               o_idle
);

  // placeholder body, replaced by the unit owner
  assign o_det_ready = '0;
  assign o_ego_valid = '0;
  assign o_ego = '0;
  assign o_idle = '0;

endmodule
