// =============================================================================
// tdbs_grid.sv : world-aligned scrolling grid
// =============================================================================

module tdbs_grid
  import tdbs_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  ctx_t       [NUM_CTX-1:0] i_ctx,
    input  logic                     i_soft_reset,
    input  logic                     i_flush,
    input  logic                     i_p2_start_valid,
    input  logic       [  TAG_W-1:0] i_p2_start_tag,
    input  logic                     i_grid_restart,
    input  ego_t                     i_ego,
    input  logic       [ TIME_W-1:0] i_frame_time,
    input  logic                     i_pt_valid,
    output logic                     o_pt_ready,
    input  polar_t                   i_pt,
    output logic                     o_grid_valid,
    input  logic                     i_grid_ready,
    output grid_beat_t               o_grid,
    output logic                     o_grid_done_valid,
    output logic       [  TAG_W-1:0] o_grid_done_tag,
    output logic                     o_idle
);

  localparam int unsigned ROT_W = 30;
  localparam int unsigned DIST_W = 28;
  localparam int unsigned SIDE_W = LOG_W;
  localparam int unsigned ADDR_W = 13;
  localparam int unsigned WORD_W = 8 * LOG_W;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_POSE,
    ST_DECAY,
    ST_MERGE,
    ST_DRAIN,
    ST_OUT,
    ST_FLUSH
  } state_e;

  // ===========================================================================
  // Frame control
  // ===========================================================================
  state_e             state_r;
  state_e             state_nxt;
  logic               ready_r;
  logic               ready_nxt;
  logic               start_pending_r;
  logic               start_pending_nxt;
  logic               done_r;
  logic               done_nxt;
  logic   [TAG_W-1:0] tag_r;
  logic   [LOG_W-1:0] decay_r;
  logic   [     15:0] range_bin_r;

  logic               stop;
  logic               start;
  logic               accept;
  logic               cell_in;
  logic               pose_start;
  logic               pose_done;
  logic               pose_busy;
  logic               decay_start;
  logic               decay_issued;
  logic               rot_busy;
  logic               store_busy;
  logic               out_start;
  logic               out_done;
  logic               out_busy;
  logic               units_busy;

  assign stop       = i_flush || i_soft_reset;
  assign start      = state_r == ST_IDLE && i_p2_start_valid && !stop;
  assign accept     = i_pt_valid && ready_r;
  assign cell_in    = accept && state_r == ST_MERGE && !stop;
  assign units_busy = pose_busy || rot_busy || store_busy || out_busy;

  always_comb begin
    state_nxt         = state_r;
    start_pending_nxt = start_pending_r;
    done_nxt          = 1'b0;
    pose_start        = 1'b0;
    decay_start       = 1'b0;
    out_start         = 1'b0;

    unique case (state_r)
      ST_IDLE: begin
        if (start) begin
          pose_start        = 1'b1;
          start_pending_nxt = 1'b0;
          state_nxt         = ST_POSE;
        end
      end
      ST_POSE: begin
        if (pose_done) begin
          decay_start = 1'b1;
          state_nxt   = ST_DECAY;
        end
      end
      ST_DECAY: begin
        if (decay_issued) begin
          state_nxt = ST_MERGE;
        end
      end
      ST_MERGE: begin
        if (accept && i_pt.last) begin
          state_nxt = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (!rot_busy && !store_busy) begin
          out_start = 1'b1;
          state_nxt = ST_OUT;
        end
      end
      ST_OUT: begin
        if (out_done) begin
          done_nxt  = 1'b1;
          state_nxt = ST_IDLE;
        end
      end
      default: begin
        if (!units_busy) begin
          state_nxt = ST_IDLE;
        end
      end
    endcase

    // A pass cut short leaves the grid half decayed or half merged, so the
    // next frame starts the grid again whatever ctl says.
    if (stop && state_r != ST_IDLE && state_r != ST_FLUSH) begin
      state_nxt         = ST_FLUSH;
      start_pending_nxt = 1'b1;
      done_nxt          = 1'b0;
      decay_start       = 1'b0;
      out_start         = 1'b0;
    end
    if (i_soft_reset) begin
      start_pending_nxt = 1'b1;
    end

    // The store merges one cell per two cycles
    ready_nxt = state_nxt == ST_MERGE || state_nxt == ST_FLUSH || (state_nxt == ST_IDLE && stop);
    if (state_nxt == ST_MERGE && cell_in) begin
      ready_nxt = 1'b0;
    end
    if (state_r == ST_MERGE && accept && i_pt.last) begin
      ready_nxt = stop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_IDLE;
      ready_r         <= 1'b0;
      start_pending_r <= 1'b1;
      done_r          <= 1'b0;
    end else begin
      state_r         <= state_nxt;
      ready_r         <= ready_nxt;
      start_pending_r <= start_pending_nxt;
      done_r          <= done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      tag_r       <= i_p2_start_tag;
      decay_r     <= i_ctx[i_p2_start_tag].cfg.grid_decay;
      range_bin_r <= i_ctx[i_p2_start_tag].cfg.range_bin;
    end
  end

  // ===========================================================================
  // Pose
  // ===========================================================================
  logic                     pose_rot_valid;
  logic        [DIST_W-1:0] pose_rot_dist;
  logic        [      15:0] pose_rot_heading;
  logic                     pose_rot_done;
  logic        [      15:0] pos_x;
  logic        [      15:0] pos_y;
  logic        [      23:0] phi;
  logic                     clear;
  logic        [       7:0] old_origin_x;
  logic        [       7:0] old_origin_y;
  logic signed [       9:0] shift_x;
  logic signed [       9:0] shift_y;

  logic                     rot_valid;
  logic                     rot_pose;
  logic signed [ ROT_W-1:0] rot_comp_x;
  logic signed [ ROT_W-1:0] rot_comp_y;
  logic        [SIDE_W-1:0] rot_side;

  assign pose_rot_done = rot_valid && rot_pose && state_r == ST_POSE;

  tdbs_grid_pose #(
      .ROT_W (ROT_W),
      .DIST_W(DIST_W)
  ) u_pose (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (stop || state_r == ST_FLUSH),
      .i_start       (pose_start),
      .i_first       (start_pending_r || i_grid_restart),
      .i_time        (i_frame_time),
      .i_speed       (i_ego.pose_speed),
      .i_heading     (i_ego.pose_heading),
      .i_yaw         (i_ego.pose_yaw),
      .i_mount_x     (i_ctx[i_p2_start_tag].cfg.mount_x),
      .i_mount_y     (i_ctx[i_p2_start_tag].cfg.mount_y),
      .i_mount_yaw   (i_ctx[i_p2_start_tag].cfg.mount_yaw),
      .o_rot_valid   (pose_rot_valid),
      .o_rot_dist    (pose_rot_dist),
      .o_rot_heading (pose_rot_heading),
      .i_rot_valid   (pose_rot_done),
      .i_rot_x       (rot_comp_x),
      .i_rot_y       (rot_comp_y),
      .o_done        (pose_done),
      .o_busy        (pose_busy),
      .o_pos_x       (pos_x),
      .o_pos_y       (pos_y),
      .o_phi         (phi),
      .o_clear       (clear),
      .o_old_origin_x(old_origin_x),
      .o_old_origin_y(old_origin_y),
      .o_shift_x     (shift_x),
      .o_shift_y     (shift_y)
  );

  // ===========================================================================
  // Rotation to world
  // ===========================================================================

  tdbs_grid_rot #(
      .ROT_W (ROT_W),
      .DIST_W(DIST_W),
      .SIDE_W(SIDE_W)
  ) u_rot (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_phi      (phi),
      .i_range_bin(range_bin_r),
      .i_valid    (cell_in || pose_rot_valid),
      .i_pose     (pose_rot_valid),
      .i_range    (i_pt.range_bin),
      .i_angle    (pose_rot_valid ? pose_rot_heading : i_pt.azimuth),
      .i_dist     (pose_rot_dist),
      .i_side     (i_pt.power),
      .o_valid    (rot_valid),
      .o_pose     (rot_pose),
      .o_comp_x   (rot_comp_x),
      .o_comp_y   (rot_comp_y),
      .o_side     (rot_side),
      .o_busy     (rot_busy)
  );

  // ===========================================================================
  // Storage and write-out
  // ===========================================================================
  logic              cell_valid;
  logic              out_ren;
  logic [ADDR_W-1:0] out_raddr;
  logic [WORD_W-1:0] rdata;

  assign cell_valid = rot_valid && !rot_pose && (state_r == ST_MERGE || state_r == ST_DRAIN)
      && !stop;

  tdbs_grid_store #(
      .ROT_W(ROT_W)
  ) u_store (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (stop || state_r == ST_FLUSH),
      .i_decay_start (decay_start),
      .i_clear       (clear),
      .i_old_origin_x(old_origin_x),
      .i_old_origin_y(old_origin_y),
      .i_shift_x     (shift_x),
      .i_shift_y     (shift_y),
      .i_decay       (decay_r),
      .o_decay_issued(decay_issued),
      .i_cell_valid  (cell_valid),
      .i_comp_x      (rot_comp_x),
      .i_comp_y      (rot_comp_y),
      .i_power       (rot_side),
      .i_pos_x       (pos_x),
      .i_pos_y       (pos_y),
      .i_out_ren     (out_ren),
      .i_out_raddr   (out_raddr),
      .o_rdata       (rdata),
      .o_busy        (store_busy)
  );

  tdbs_grid_out u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_abort     (stop || state_r == ST_FLUSH),
      .i_start     (out_start),
      .i_tag       (tag_r),
      .i_origin_x  (pos_x[15:8] ^ 8'h80),
      .i_origin_y  (pos_y[15:8] ^ 8'h80),
      .o_ren       (out_ren),
      .o_raddr     (out_raddr),
      .i_rdata     (rdata),
      .o_grid_valid(o_grid_valid),
      .i_grid_ready(i_grid_ready),
      .o_grid      (o_grid),
      .o_done      (out_done),
      .o_busy      (out_busy)
  );

  assign o_pt_ready        = ready_r;
  assign o_grid_done_valid = done_r;
  assign o_grid_done_tag   = tag_r;
  assign o_idle            = state_r == ST_IDLE && !units_busy;

  // the grid moves by the pose velocity alone
  logic unused_ego;
  assign unused_ego = ^{i_ego.tag, i_ego.vx, i_ego.vy, i_ego.speed, i_ego.heading, i_ego.yaw,
                        i_ego.health, i_ego.good, i_ego.in_range, i_ego.pose_src};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic stop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_r <= 1'b0;
    end else begin
      stop_r <= stop;
    end
  end

  // The ready stays high in the first cycle after a stop, where a cell would
  // be dropped, so the producer holds its valid low until then
  a_no_cell_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop_r && !stop |-> !i_pt_valid);

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_p2_start_valid && !stop |-> state_r == ST_IDLE);

  a_no_cell_before_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && !stop |-> state_r == ST_MERGE || state_r == ST_FLUSH
                   || state_r == ST_IDLE);

  a_no_cell_in_decay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_DECAY || state_r == ST_POSE |-> !ready_r);

  a_cell_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cell_in |-> i_pt.tag == tag_r);

  a_pt_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_pt_valid && !o_pt_ready && !stop |=> stop || i_pt_valid && $stable(
      i_pt
  ));

  a_grid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_grid_valid && !i_grid_ready && !stop |=> stop || o_grid_valid && $stable(
      o_grid
  ));

  a_beats_only_in_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grid_valid |-> state_r == ST_OUT);

  a_done_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_grid_done_valid |-> $past(
      o_grid_valid && i_grid_ready && o_grid.last, 2
  ));

  // ctl starts the grid on every frame without a pose velocity
  a_no_pose_restarts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   start && i_ego.pose_src == POSE_NONE |-> i_grid_restart);

  a_merge_after_decay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_DECAY && state_nxt == ST_MERGE |-> decay_issued);

  // A merge reads its word and writes it back a cycle later, so cells enter
  // the one-port store at most every other cycle
  a_cell_every_other :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cell_in |=> !cell_in);

  // The rotator carries one pose item, in the pose step only
  a_pose_item_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pose_rot_valid |-> state_r == ST_POSE);

  a_pose_result_in_pose :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rot_valid && rot_pose |-> state_r == ST_POSE || state_r == ST_FLUSH);

  // Write-out reads start only after the last merge has been written back
  a_out_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_start |-> !rot_busy && !store_busy);

  // A cut pass always starts the grid again
  a_flush_restarts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_FLUSH |-> start_pending_r);
`endif

endmodule
