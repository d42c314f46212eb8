// =============================================================================
// tdbs_ego.sv : sensor velocity estimator
// =============================================================================

module tdbs_ego
  import tdbs_pkg::*;
  import tdbs_ego_pkg::*;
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
    input  logic [  TAG_W-1:0] i_ego_start_tag,
    input  logic [ TIME_W-1:0] i_ego_time,
    input  logic [       31:0] i_can_speed,
    input  logic [ TIME_W-1:0] i_can_speed_ts,
    input  logic [       31:0] i_can_yaw,
    input  logic [ TIME_W-1:0] i_can_yaw_ts,
    output logic               o_ego_valid,
    output ego_t               o_ego,
    output logic               o_idle
);

  localparam int DET_W = BIN_W + DOP_W + $bits(cell_t);
  localparam int DET_ADDR_W = $clog2(MAX_DET);
  localparam int AGE_W = TIME_W + 1;
  localparam int SPEED_MIN = 98_304;
  localparam int SPEED_MAX = 2_621_440;

  localparam int H_GOOD = 0;
  localparam int H_IN_RANGE = 1;
  localparam int H_SPEED_FRESH = 2;
  localparam int H_YAW_FRESH = 3;
  localparam int H_SRC_CAN = 4;
  localparam int H_SRC_RADAR = 5;
  localparam int H_YAW_HELD = 6;
  localparam int H_YAW_RADAR = 7;
  localparam int H_FIT_VALID = 8;
  localparam int H_DISAGREE = 9;
  localparam int H_JUMP = 10;
  localparam int H_PRED_CAN = 11;
  localparam int H_PRED_PREV = 12;
  localparam int H_INLIERS = 13;
  localparam int DIFF_W = VEL_W + 2;
  localparam int AGE_TOP = AGE_SHIFT + AGE_UNITS_W;
  localparam int STEP_W = LIMIT_W;
  localparam int WIDE_GATE_W = STEP_W - 8 + 2;
  localparam int MOUNT_SUM_W = 17;
  localparam int LEVER_W = MOUNT_SUM_W + 8;
  localparam int GATE_SUM_W = MOUNT_SUM_W;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_AGE,
    ST_FRESH,
    ST_JUMP_STEP,
    ST_JUMP_LIMIT,
    ST_CAN_YAW,
    ST_CAN_START,
    ST_CAN,
    ST_PREDICT,
    ST_FIT_START,
    ST_FIT,
    ST_SELECT,
    ST_GATE,
    ST_JUDGE,
    ST_RESULT,
    ST_FORWARD,
    ST_SPEED_GATE,
    ST_DONE
  } state_e;

  function automatic logic signed [VEL_W-1:0] sat_can(input logic [31:0] value);
    if ($signed(value) > 32'sd8388607) begin
      return VEL_W'(8_388_607);
    end
    if ($signed(value) < -32'sd8388608) begin
      return VEL_W'(-8_388_608);
    end
    return VEL_W'(value);
  endfunction

  function automatic logic signed [V10_W-1:0] round6(input logic signed [VEL_W-1:0] value);
    return V10_W'((V10_W + 6)'(value) + (V10_W + 6)'(32) >>> 6);
  endfunction

  function automatic logic [MOUNT_SUM_W-1:0] mount_abs(input logic signed [15:0] value);
    logic signed [MOUNT_SUM_W-1:0] wide;
    wide = MOUNT_SUM_W'(value);
    return wide[MOUNT_SUM_W-1] ? -wide : wide;
  endfunction

  function automatic logic [DIFF_W-1:0] abs_diff(input logic signed [VEL_W-1:0] a,
                                                 input logic signed [VEL_W-1:0] b);
    logic signed [DIFF_W-1:0] diff;
    diff = DIFF_W'(a) - DIFF_W'(b);
    return diff[DIFF_W-1] ? -diff : diff;
  endfunction

  logic flush;

  assign flush = i_flush || i_soft_reset;

  // ===========================================================================
  // Detection list
  // ===========================================================================
  // Detections are kept for the radar fit. Writes beyond the cap are dropped
  // without back-pressure, because pass 1 never sends more than the cap. The
  // list is read only while the stage runs, when no detection is accepted.
  logic                  det_ready_r;
  logic [  DET_ADDR_W:0] det_count_r;
  logic [  DET_ADDR_W:0] det_count_nxt;
  logic                  det_write;
  logic [     DET_W-1:0] det_rdata;
  logic                  prep_rd_en;
  logic [DET_ADDR_W-1:0] prep_rd_addr;

  always_comb begin
    det_write = i_det_valid && det_ready_r && !det_count_r[DET_ADDR_W];
  end

  tdbs_ram_sp #(
      .DEPTH(MAX_DET),
      .WIDTH(DET_W)
  ) u_dets (
      .i_clk  (i_clk),
      .i_en   (det_write || prep_rd_en),
      .i_we   (det_write),
      .i_addr (det_write ? det_count_r[DET_ADDR_W-1:0] : prep_rd_addr),
      .i_wdata({i_det.range_bin, i_det.dop, i_det.word}),
      .o_rdata(det_rdata)
  );

  // ===========================================================================
  // Sequencer state
  // ===========================================================================
  state_e                        state_r;
  state_e                        state_nxt;
  logic        [      TAG_W-1:0] tag_r;
  logic        [     TIME_W-1:0] time_r;
  logic        [     TIME_W-1:0] speed_ts_r;
  logic        [     TIME_W-1:0] yaw_ts_r;
  logic        [           31:0] max_age_r;
  logic signed [      VEL_W-1:0] can_speed_r;
  logic signed [      VEL_W-1:0] yaw_r;
  logic signed [      VEL_W-1:0] can_yaw_r;
  logic signed [           15:0] mount_x_r;
  logic signed [           15:0] mount_y_r;
  logic        [           15:0] mount_yaw_r;
  logic        [      AGE_W-1:0] speed_age_r;
  logic        [      AGE_W-1:0] yaw_age_r;
  logic        [     TIME_W-1:0] speed_lead_r;
  logic        [     TIME_W-1:0] yaw_lead_r;
  logic                          speed_fresh_r;
  logic                          yaw_fresh_r;
  logic signed [      VEL_W-1:0] vx_r;
  logic signed [      VEL_W-1:0] vy_r;
  logic        [    LOG2N_W-1:0] log2_nd_r;
  logic        [      NTX_W-1:0] n_tx_r;
  logic        [      VEL_W-1:0] span_r;
  logic        [           15:0] gate_r;
  logic        [           15:0] seq_r;
  logic        [      AGE_W-1:0] prev_age_r;
  logic                          prev_ok_r;
  logic                          pred_r;
  logic signed [      V10_W-1:0] vx10_r;
  logic signed [      V10_W-1:0] vy10_r;
  logic        [     DIFF_W-1:0] ref_diff_x_r;
  logic        [     DIFF_W-1:0] ref_diff_y_r;
  logic        [     DIFF_W-1:0] prev_diff_x_r;
  logic        [     DIFF_W-1:0] prev_diff_y_r;
  logic                          disagree_r;
  logic                          jump_r;
  logic        [AGE_UNITS_W-1:0] age_units_r;
  logic        [     STEP_W-1:0] jump_step_r;
  logic        [    LIMIT_W-1:0] jump_limit_r;
  logic signed [        U_W-1:0] ref_x_r;
  logic signed [        U_W-1:0] ref_y_r;
  logic        [           15:0] ref_gate_r;
  logic        [MOUNT_SUM_W-1:0] mount_sum_r;
  logic        [    LEVER_W-1:0] lever_step;
  logic        [ GATE_SUM_W-1:0] lever_gate;
  logic        [           15:0] lever_gate_r;
  logic        [      FWD_W-1:0] forward_diff_r;
  logic                          speed_disagree_r;

  // radar fit
  logic                          can_fresh;
  logic                          radar_yaw_ok;
  logic                          prev_usable;
  logic                          ref_valid;
  logic                          ref_can;
  logic signed [      VEL_W-1:0] ref_vx;
  logic signed [      VEL_W-1:0] ref_vy;
  logic        [WIDE_GATE_W-1:0] wide_gate;
  logic                          fit_start;
  logic                          entry_valid;
  fit_entry_t                    entry;
  logic                          prep_done;
  logic                          prep_idle;
  logic                          fit_done;
  logic                          fit_valid;
  logic signed [      VEL_W-1:0] fit_vx;
  logic signed [      VEL_W-1:0] fit_vy;
  logic        [      CNT_W-1:0] fit_inliers;
  logic        [      CNT_W-1:0] fit_usable;
  logic                          fit_idle;

  // kinematics
  logic                          can_done;
  logic signed [      VEL_W-1:0] can_vx;
  logic signed [      VEL_W-1:0] can_vy;
  logic        [      VEL_W-1:0] can_form_speed;
  logic        [           15:0] can_form_heading;
  logic                          result_done;
  logic        [      VEL_W-1:0] speed;
  logic        [           15:0] heading;
  logic signed [      VEL_W-1:0] radar_yaw;
  logic signed [      FWD_W-1:0] forward;
  logic                          kinematics_idle;

  // last good result
  logic                          prev_valid_r;
  logic signed [      VEL_W-1:0] prev_vx_r;
  logic signed [      VEL_W-1:0] prev_vy_r;
  logic        [      VEL_W-1:0] prev_speed_r;
  logic        [           15:0] prev_heading_r;
  logic signed [      VEL_W-1:0] prev_yaw_r;
  logic        [     TIME_W-1:0] prev_time_r;

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  ctx_t                          start_ctx;

  always_comb begin
    start_ctx = i_ctx[i_ego_start_tag];
    state_nxt = state_r;

    case (state_r)
      ST_IDLE: begin
        if (i_ego_start_valid) begin
          state_nxt = ST_AGE;
        end
      end

      ST_AGE:        state_nxt = ST_FRESH;
      ST_FRESH:      state_nxt = ST_JUMP_STEP;
      ST_JUMP_STEP:  state_nxt = ST_JUMP_LIMIT;
      ST_JUMP_LIMIT: state_nxt = ST_CAN_YAW;
      ST_CAN_YAW:    state_nxt = ST_CAN_START;
      ST_CAN_START:  state_nxt = ST_CAN;

      ST_CAN: begin
        if (can_done) begin
          state_nxt = ST_PREDICT;
        end
      end

      ST_PREDICT:   state_nxt = ST_FIT_START;
      ST_FIT_START: state_nxt = ST_FIT;

      ST_FIT: begin
        if (fit_done) begin
          state_nxt = ST_SELECT;
        end
      end

      ST_SELECT: state_nxt = ST_GATE;
      ST_GATE:   state_nxt = ST_JUDGE;
      ST_JUDGE:  state_nxt = ST_RESULT;

      ST_RESULT: begin
        if (result_done) begin
          state_nxt = ST_FORWARD;
        end
      end

      ST_FORWARD:    state_nxt = ST_SPEED_GATE;
      ST_SPEED_GATE: state_nxt = ST_DONE;

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase

    if (flush) begin
      state_nxt = ST_IDLE;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      det_ready_r <= 1'b0;
      det_count_r <= '0;
    end else begin
      state_r     <= state_nxt;
      det_ready_r <= state_nxt == ST_IDLE;
      det_count_r <= det_count_nxt;
    end
  end

  always_comb begin
    det_count_nxt = det_count_r + (DET_ADDR_W + 1)'(det_write);
    if (flush || state_r == ST_DONE) begin
      det_count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_ego_start_valid) begin
      tag_r       <= i_ego_start_tag;
      time_r      <= i_ego_time;
      speed_ts_r  <= i_can_speed_ts;
      yaw_ts_r    <= i_can_yaw_ts;
      max_age_r   <= start_ctx.cfg.can_max_age;
      can_speed_r <= sat_can(i_can_speed);
      yaw_r       <= sat_can(i_can_yaw);
      mount_x_r   <= start_ctx.cfg.mount_x;
      mount_y_r   <= start_ctx.cfg.mount_y;
      mount_yaw_r <= start_ctx.cfg.mount_yaw;
      log2_nd_r   <= start_ctx.log2_nd;
      n_tx_r      <= start_ctx.cfg.n_tx;
      span_r      <= start_ctx.cfg.vel_span;
      gate_r      <= start_ctx.cfg.ego_gate;
      seq_r       <= start_ctx.seq[15:0];
    end

    if (state_r == ST_AGE) begin
      mount_sum_r  <= mount_abs(mount_x_r) + mount_abs(mount_y_r);
      speed_age_r  <= AGE_W'(time_r) - AGE_W'(speed_ts_r);
      yaw_age_r    <= AGE_W'(time_r) - AGE_W'(yaw_ts_r);
      speed_lead_r <= speed_ts_r - time_r;
      yaw_lead_r   <= yaw_ts_r - time_r;
      prev_age_r   <= AGE_W'(time_r) - AGE_W'(prev_time_r);
    end

    // a CAN value written after the frame end is fresh within the same bound
    if (state_r == ST_FRESH) begin
      speed_fresh_r <= speed_age_r[AGE_W-1] ? speed_lead_r <= TIME_W'(max_age_r) :
          speed_age_r[TIME_W-1:0] <= TIME_W'(max_age_r);
      yaw_fresh_r <= yaw_age_r[AGE_W-1] ? yaw_lead_r <= TIME_W'(max_age_r) :
          yaw_age_r[TIME_W-1:0] <= TIME_W'(max_age_r);
    end

    // gate of a CAN reference taken without a yaw rate
    if (state_r == ST_FRESH) begin
      lever_gate_r <= (lever_gate > GATE_SUM_W'(16'hFFFF)) ? 16'hFFFF : lever_gate[15:0];
    end

    // age of the kept result in 2^20 ns units, 0 when it lies in the future
    if (state_r == ST_FRESH) begin
      if (prev_age_r[AGE_W-1]) begin
        age_units_r <= '0;
      end else if (|prev_age_r[TIME_W-1:AGE_TOP]) begin
        age_units_r <= '1;
      end else begin
        age_units_r <= prev_age_r[AGE_TOP-1:AGE_SHIFT];
      end
    end

    // allowance grows at the acceleration limit
    if (state_r == ST_JUMP_STEP) begin
      jump_step_r <= STEP_W'(age_units_r) * STEP_W'(ACC_STEP);
    end
    if (state_r == ST_JUMP_LIMIT) begin
      jump_limit_r <= LIMIT_W'(JUMP_GATE) + LIMIT_W'(jump_step_r);
    end

    // A stale CAN yaw rate is replaced before the lever arm uses it, so the
    // kept result's usability is settled ahead of the CAN start.
    if (state_r == ST_CAN_YAW) begin
      prev_ok_r <= prev_usable;
      if (yaw_fresh_r) begin
        can_yaw_r <= yaw_r;
      end else if (prev_usable) begin
        can_yaw_r <= prev_yaw_r;
      end else begin
        can_yaw_r <= '0;
      end
    end

    if (state_r == ST_PREDICT) begin
      ref_x_r <= round_to_q8(ref_vx);
      ref_y_r <= round_to_q8(ref_vy);
    end
    if (state_r == ST_FIT_START) begin
      if (can_fresh) begin
        ref_gate_r <= gate_r;
      end else if (prev_valid_r) begin
        ref_gate_r <= (wide_gate > WIDE_GATE_W'(16'hFFFF)) ? 16'hFFFF : wide_gate[15:0];
      end else begin
        ref_gate_r <= lever_gate_r;
      end
    end

    // prediction from the CAN speed, else from the last good result while a
    // quarter span still covers its jump gate
    if (state_r == ST_PREDICT) begin
      pred_r <= speed_fresh_r || prev_ok_r;
      if (speed_fresh_r) begin
        vx10_r <= round6(can_vx);
        vy10_r <= round6(can_vy);
      end else begin
        vx10_r <= round6(prev_vx_r);
        vy10_r <= round6(prev_vy_r);
      end
    end

    // result velocity and the distance of the fit from the reference
    if (state_r == ST_SELECT) begin
      vx_r         <= fit_valid ? fit_vx : can_vx;
      vy_r         <= fit_valid ? fit_vy : can_vy;
      ref_diff_x_r <= abs_diff(fit_vx, ref_vx);
      ref_diff_y_r <= abs_diff(fit_vy, ref_vy);
    end

    if (state_r == ST_GATE) begin
      disagree_r <= fit_valid && ref_valid &&
          ref_diff_x_r + ref_diff_y_r > DIFF_W'({ref_gate_r, 8'b0});
      prev_diff_x_r <= abs_diff(vx_r, prev_vx_r);
      prev_diff_y_r <= abs_diff(vy_r, prev_vy_r);
    end

    if (state_r == ST_JUDGE) begin
      jump_r <= !can_fresh && prev_valid_r && prev_diff_x_r + prev_diff_y_r > jump_limit_r;
    end

    // forward speed of the fit at the reference point against the CAN speed
    if (state_r == ST_FORWARD) begin
      forward_diff_r <= forward >= FWD_W'(can_speed_r) ? forward - FWD_W'(can_speed_r) :
          FWD_W'(can_speed_r) - forward;
    end
    if (state_r == ST_SPEED_GATE) begin
      speed_disagree_r <= fit_valid && speed_fresh_r && forward_diff_r > FWD_W'({gate_r, 8'b0});
    end
  end

  // ===========================================================================
  // Kinematics
  // ===========================================================================
  tdbs_ego_kinematics u_kinematics (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (flush),
      .i_mount_x     (mount_x_r),
      .i_mount_y     (mount_y_r),
      .i_mount_yaw   (mount_yaw_r),
      .i_can_start   (state_r == ST_CAN_START && !flush),
      .i_can_speed   (can_speed_r),
      .i_can_yaw     (can_yaw_r),
      .o_can_done    (can_done),
      .o_can_vx      (can_vx),
      .o_can_vy      (can_vy),
      .o_can_speed   (can_form_speed),
      .o_can_heading (can_form_heading),
      .i_result_start(state_r == ST_JUDGE && !flush),
      .i_vx          (vx_r),
      .i_vy          (vy_r),
      .i_yaw_fresh   (yaw_fresh_r),
      .i_radar_yaw_ok(radar_yaw_ok),
      .o_result_done (result_done),
      .o_speed       (speed),
      .o_heading     (heading),
      .o_radar_yaw   (radar_yaw),
      .o_forward     (forward),
      .o_idle        (kinematics_idle)
  );

  // ===========================================================================
  // Radar fit
  // ===========================================================================
  // With stale CAN the last good result is the reference at any age, its gate
  // widened by the allowance of the jump gate. A fresh CAN speed with neither
  // a CAN yaw rate nor a kept result gives the straight-line CAN velocity, its
  // gate widened by the lever arm of a yaw rate up to YAW_MAX. Without it a
  // queue of movers can win the consensus with a wrong heading.
  assign can_fresh = speed_fresh_r && yaw_fresh_r;
  assign ref_valid = can_fresh || prev_valid_r || speed_fresh_r;
  assign ref_can = can_fresh || (speed_fresh_r && !prev_valid_r);
  assign prev_usable = prev_valid_r && {jump_limit_r, 2'b00} < (LIMIT_W + 2)'(span_r);
  assign ref_vx = ref_can ? can_vx : prev_vx_r;
  assign ref_vy = ref_can ? can_vy : prev_vy_r;
  assign wide_gate = WIDE_GATE_W'(gate_r) + WIDE_GATE_W'(jump_step_r >> 8);
  assign lever_step = LEVER_W'(YAW_MAX) * LEVER_W'(mount_sum_r);
  assign lever_gate = GATE_SUM_W'(gate_r) + GATE_SUM_W'(lever_step >> 8);
  assign fit_start = state_r == ST_FIT_START && !flush;
  assign radar_yaw_ok = fit_valid &&
      (mount_x_r >= 16'(MOUNT_X_MIN) || mount_x_r <= -16'(MOUNT_X_MIN));

  tdbs_ego_prep u_prep (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_flush  (flush),
      .i_start  (fit_start),
      .i_count  (CNT_W'(det_count_r)),
      .i_log2_nd(log2_nd_r),
      .i_n_tx   (n_tx_r),
      .i_span   (span_r),
      .i_pred   (pred_r),
      .i_vx10   (vx10_r),
      .i_vy10   (vy10_r),
      .o_rd_en  (prep_rd_en),
      .o_rd_addr(prep_rd_addr),
      .i_rd_word(det_rdata[31:0]),
      .i_rd_dop (det_rdata[DOP_W+31:32]),
      .o_valid  (entry_valid),
      .o_entry  (entry),
      .o_done   (prep_done),
      .o_idle   (prep_idle)
  );

  tdbs_ego_fit u_fit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (flush),
      .i_start      (fit_start),
      .i_seq        (seq_r),
      .i_ref_valid  (ref_valid),
      .i_ref_x      (ref_x_r),
      .i_ref_y      (ref_y_r),
      .i_gate       (ref_gate_r),
      .i_entry_valid(entry_valid),
      .i_entry      (entry),
      .i_fill_done  (prep_done),
      .o_done       (fit_done),
      .o_valid      (fit_valid),
      .o_vx         (fit_vx),
      .o_vy         (fit_vy),
      .o_inliers    (fit_inliers),
      .o_usable     (fit_usable),
      .o_idle       (fit_idle)
  );

  // ===========================================================================
  // Result
  // ===========================================================================
  ego_t                    ego_r;
  logic                    ego_valid_r;
  logic                    disagree;
  logic                    good;
  logic                    in_range;
  logic        [      2:0] inlier_bucket;
  logic signed [VEL_W-1:0] result_yaw;

  // with neither a fresh CAN speed nor a kept result nothing checks the fit
  always_comb begin
    disagree = disagree_r || speed_disagree_r;
    good = (fit_valid || can_fresh) && (speed_fresh_r || prev_valid_r) && !disagree && !jump_r;
    in_range = speed >= VEL_W'(SPEED_MIN) && speed <= VEL_W'(SPEED_MAX);
    inlier_bucket = (fit_inliers >= CNT_W'(112)) ? 3'd7 : fit_inliers[6:4];
    if (yaw_fresh_r) begin
      result_yaw = yaw_r;
    end else if (radar_yaw_ok) begin
      result_yaw = radar_yaw;
    end else begin
      result_yaw = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ego_valid_r <= 1'b0;
      ego_r       <= '0;
    end else begin
      ego_valid_r <= state_r == ST_DONE && !flush;
      if (state_r == ST_DONE && !flush) begin
        ego_r.tag                   <= tag_r;
        ego_r.vx                    <= vx_r;
        ego_r.vy                    <= vy_r;
        ego_r.speed                 <= speed;
        ego_r.heading               <= heading;
        ego_r.yaw                   <= result_yaw;
        ego_r.health                <= '0;
        ego_r.health[H_GOOD]        <= good;
        ego_r.health[H_IN_RANGE]    <= in_range;
        ego_r.health[H_SPEED_FRESH] <= speed_fresh_r;
        ego_r.health[H_YAW_FRESH]   <= yaw_fresh_r;
        ego_r.health[H_SRC_CAN]     <= !fit_valid;
        ego_r.health[H_SRC_RADAR]   <= fit_valid;
        ego_r.health[H_YAW_HELD]    <= !yaw_fresh_r && !radar_yaw_ok;
        ego_r.health[H_YAW_RADAR]   <= !yaw_fresh_r && radar_yaw_ok;
        ego_r.health[H_FIT_VALID]   <= fit_valid;
        ego_r.health[H_DISAGREE]    <= disagree;
        ego_r.health[H_JUMP]        <= jump_r;
        ego_r.health[H_PRED_CAN]    <= speed_fresh_r;
        ego_r.health[H_PRED_PREV]   <= !speed_fresh_r && prev_ok_r;
        ego_r.health[H_INLIERS+:3]  <= inlier_bucket;
        ego_r.good                  <= good;
        ego_r.in_range              <= in_range;

        // pose velocity, the best one known when the result is not good
        if (good) begin
          ego_r.pose_src     <= POSE_RESULT;
          ego_r.pose_speed   <= speed;
          ego_r.pose_heading <= heading;
          ego_r.pose_yaw     <= result_yaw;
        end else if (speed_fresh_r) begin
          ego_r.pose_src     <= POSE_CAN;
          ego_r.pose_speed   <= can_form_speed;
          ego_r.pose_heading <= can_form_heading;
          ego_r.pose_yaw     <= can_yaw_r;
        end else if (prev_ok_r) begin
          ego_r.pose_src     <= POSE_KEPT;
          ego_r.pose_speed   <= prev_speed_r;
          ego_r.pose_heading <= prev_heading_r;
          ego_r.pose_yaw     <= can_yaw_r;
        end else begin
          ego_r.pose_src     <= POSE_NONE;
          ego_r.pose_speed   <= '0;
          ego_r.pose_heading <= '0;
          ego_r.pose_yaw     <= '0;
        end
      end
    end
  end

  // the last good result predicts, holds and gates the next frames
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
    end else if (i_soft_reset) begin
      prev_valid_r <= 1'b0;
    end else if (state_r == ST_DONE && !flush && good) begin
      prev_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DONE && !flush && good) begin
      prev_vx_r      <= vx_r;
      prev_vy_r      <= vy_r;
      prev_speed_r   <= speed;
      prev_heading_r <= heading;
      prev_yaw_r     <= result_yaw;
      prev_time_r    <= time_r;
    end
  end

  assign o_ego_valid = ego_valid_r;
  assign o_ego       = ego_r;
  assign o_det_ready = det_ready_r;
  assign o_idle      = state_r == ST_IDLE && kinematics_idle && prep_idle && fit_idle;

  logic unused;
  assign unused = ^{det_rdata[DET_W-1:DOP_W+32], i_det.tag, i_det.last, start_ctx,
                    i_can_speed[31:VEL_W], i_can_yaw[31:VEL_W], fit_usable,
                    wide_gate[WIDE_GATE_W-1:16]};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ego_start_valid && !flush |-> state_r == ST_IDLE);

  a_result_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ego_valid |=> !o_ego_valid);

  a_result_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ego_valid |=> $stable(
      o_ego
  ) || $past(
      state_r == ST_DONE
  ));

  a_list_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prep_rd_en |-> !det_write);

  // health is never good while a valid fit and the reference differ beyond the gate
  a_good_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_DONE && good && fit_valid && ref_valid |->
                   abs_diff(
      fit_vx, ref_vx
  ) + abs_diff(
      fit_vy, ref_vy
  ) <= DIFF_W'({ref_gate_r, 8'b0}));

  // a radar-only result never jumps beyond the acceleration limit
  a_good_no_jump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_DONE && good && !can_fresh && prev_valid_r |->
                   abs_diff(
      vx_r, prev_vx_r
  ) + abs_diff(
      vy_r, prev_vy_r
  ) <= jump_limit_r);

  // a fresh CAN speed holds the fit's forward speed whatever the yaw freshness
  a_good_speed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_DONE && good && fit_valid && speed_fresh_r |->
                   forward_diff_r <= FWD_W'({gate_r, 8'b0}));

  a_good_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_DONE && good |-> speed_fresh_r || prev_valid_r);

  // P and the lever-arm yaw rate are settled before the CAN start
  a_jump_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_CAN_YAW |-> jump_limit_r == LIMIT_W'(JUMP_GATE) + LIMIT_W'(
      jump_step_r
  ));

  // a stale CAN yaw rate never reaches the lever arm
  a_stale_yaw_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_CAN_START && !yaw_fresh_r |->
                   can_yaw_r == (prev_ok_r ? prev_yaw_r : '0));

  a_pose_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ego_valid |-> (o_ego.pose_src == POSE_RESULT) == o_ego.good);

  a_pose_can_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ego_valid && o_ego.pose_src == POSE_CAN |-> o_ego.health[H_SPEED_FRESH]);

  a_pose_kept_predicts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ego_valid && o_ego.pose_src == POSE_KEPT |->
                   !o_ego.health[H_SPEED_FRESH] && o_ego.health[H_PRED_PREV]);

  // a kept pose turns at the fresh CAN yaw rate
  a_pose_kept_yaw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ego_valid && o_ego.pose_src == POSE_KEPT && o_ego.health[H_YAW_FRESH] |->
                   o_ego.pose_yaw == o_ego.yaw);

  // a straight-line CAN reference has the lever-arm gate
  logic [31:0] lever_gate_check;

  always_comb begin
    lever_gate_check = 32'(gate_r) +
        (32'(YAW_MAX) * (32'(mount_abs(mount_x_r)) + 32'(mount_abs(mount_y_r))) >> 8);
    if (lever_gate_check > 32'hFFFF) begin
      lever_gate_check = 32'hFFFF;
    end
  end

  a_can_reference_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_FIT && speed_fresh_r && !yaw_fresh_r && !prev_valid_r |->
                   ref_valid && ref_can && 32'(ref_gate_r) == lever_gate_check);

  a_pose_none_still :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ego_valid && o_ego.pose_src == POSE_NONE |->
                   o_ego.pose_speed == '0 && o_ego.pose_heading == '0 && o_ego.pose_yaw == '0);

  a_yaw_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ego_valid |-> !(o_ego.health[H_YAW_HELD] && o_ego.health[H_YAW_RADAR]) &&
                   (o_ego.health[H_YAW_FRESH] || o_ego.health[H_YAW_HELD] ||
                    o_ego.health[H_YAW_RADAR]));

  a_held_yaw_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ego_valid && o_ego.health[H_YAW_HELD] |-> o_ego.yaw == '0);

  a_no_lost_detection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_det_valid && o_det_ready |-> !det_count_r[DET_ADDR_W]);
`endif

endmodule
