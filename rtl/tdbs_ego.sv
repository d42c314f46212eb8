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

  localparam int CORDIC_W = 30;
  localparam int Z_W = 24;
  localparam int ITERS = 20;
  localparam int ITER_W = 5;
  localparam int GUARD = 4;
  localparam int MUL_A_W = CORDIC_W;
  localparam int MUL_B_W = 18;
  localparam int PROD_W = MUL_A_W + MUL_B_W;
  localparam int DET_W = BIN_W + DOP_W + $bits(cell_t);
  localparam int DET_ADDR_W = $clog2(MAX_DET);
  localparam int AGE_W = TIME_W + 1;

  // round(2^18 / K_20)
  localparam logic [MUL_B_W-1:0] GAIN_COMP = MUL_B_W'(159188);
  localparam int SPEED_MIN = 98_304;
  localparam int SPEED_MAX = 2_621_440;

  localparam int H_GOOD = 0;
  localparam int H_IN_RANGE = 1;
  localparam int H_SPEED_FRESH = 2;
  localparam int H_YAW_FRESH = 3;
  localparam int H_SRC_CAN = 4;
  localparam int H_SRC_RADAR = 5;
  localparam int H_YAW_HELD = 6;
  localparam int H_FIT_VALID = 8;
  localparam int H_DISAGREE = 9;
  localparam int H_JUMP = 10;
  localparam int H_PRED_CAN = 11;
  localparam int H_PRED_PREV = 12;
  localparam int H_INLIERS = 13;
  localparam int DIFF_W = VEL_W + 2;
  localparam int AGE_TOP = AGE_SHIFT + AGE_UNITS_W;
  localparam int STEP_W = LIMIT_W - 1;

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_AGE,
    ST_FRESH,
    ST_LEVER_Y,
    ST_LEVER_X,
    ST_LEVER,
    ST_ROTATE,
    ST_COMP_X,
    ST_COMP_Y,
    ST_PREDICT,
    ST_FIT_START,
    ST_FIT,
    ST_SELECT,
    ST_GATE,
    ST_JUDGE,
    ST_VECTOR,
    ST_COMP_S,
    ST_DONE
  } state_e;

  typedef logic [Z_W-1:0] atan_table_t[ITERS];

  function automatic atan_table_t make_atan_table();
    atan_table_t result;
    real         pi;

    // A real localparam would stop the unit being a black box under the top
    pi = 3.14159265358979323846;
    for (int i = 0; i < ITERS; i++) begin
      result[i] = Z_W'(int'(16777216.0 * $atan(2.0 ** (-real'(i))) / (2.0 * pi)));
    end
    return result;
  endfunction

  localparam atan_table_t ATAN = make_atan_table();

  function automatic logic signed [VEL_W-1:0] sat_vel(input logic signed [PROD_W-1:0] value);
    if (value > PROD_W'(2 ** (VEL_W - 1) - 1)) begin
      return VEL_W'(2 ** (VEL_W - 1) - 1);
    end
    if (value < -PROD_W'(2 ** (VEL_W - 1))) begin
      return VEL_W'(-(2 ** (VEL_W - 1)));
    end
    return VEL_W'(value);
  endfunction

  function automatic logic signed [V10_W-1:0] round6(input logic signed [VEL_W-1:0] value);
    return V10_W'((V10_W + 6)'(value) + (V10_W + 6)'(32) >>> 6);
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
  logic signed [           15:0] mount_x_r;
  logic signed [           15:0] mount_y_r;
  logic        [           15:0] mount_yaw_r;
  logic        [      AGE_W-1:0] speed_age_r;
  logic        [      AGE_W-1:0] yaw_age_r;
  logic                          speed_fresh_r;
  logic                          yaw_fresh_r;
  logic signed [     PROD_W-1:0] lever_y_r;
  logic signed [      VEL_W-1:0] mount_vx_r;
  logic signed [      VEL_W-1:0] mount_vy_r;
  logic signed [      VEL_W-1:0] can_vx_r;
  logic signed [      VEL_W-1:0] can_vy_r;
  logic signed [      VEL_W-1:0] vx_r;
  logic signed [      VEL_W-1:0] vy_r;
  logic        [      VEL_W-1:0] speed_r;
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
  logic        [     DIFF_W-1:0] can_diff_x_r;
  logic        [     DIFF_W-1:0] can_diff_y_r;
  logic        [     DIFF_W-1:0] prev_diff_x_r;
  logic        [     DIFF_W-1:0] prev_diff_y_r;
  logic                          disagree_r;
  logic                          jump_r;
  logic        [AGE_UNITS_W-1:0] age_units_r;
  logic        [     STEP_W-1:0] jump_step_r;
  logic        [    LIMIT_W-1:0] jump_limit_r;
  logic signed [        U_W-1:0] ref_x_r;
  logic signed [        U_W-1:0] ref_y_r;

  // radar fit
  logic                          can_fresh;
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

  // last good result
  logic                          prev_valid_r;
  logic signed [      VEL_W-1:0] prev_vx_r;
  logic signed [      VEL_W-1:0] prev_vy_r;
  logic        [     TIME_W-1:0] prev_time_r;

  // multiplier
  logic                          mul_start;
  logic signed [    MUL_A_W-1:0] mul_a_in;
  logic        [    MUL_B_W-1:0] mul_b_in;
  logic                          mul_neg_in;
  logic signed [     PROD_W-1:0] mul_a_r;
  logic        [    MUL_B_W-1:0] mul_b_r;
  logic                          mul_neg_r;
  logic signed [     PROD_W-1:0] mul_acc_r;
  logic                          mul_busy_r;
  logic signed [     PROD_W-1:0] product;
  logic                          mul_done;

  // CORDIC
  logic                          cordic_start;
  logic                          cordic_vector;
  logic signed [   CORDIC_W-1:0] cordic_x_in;
  logic signed [   CORDIC_W-1:0] cordic_y_in;
  logic signed [        Z_W-1:0] cordic_z_in;
  logic signed [   CORDIC_W-1:0] x_r;
  logic signed [   CORDIC_W-1:0] y_r;
  logic signed [        Z_W-1:0] z_r;
  logic        [     ITER_W-1:0] iter_r;
  logic                          cordic_busy_r;
  logic                          vector_r;
  logic                          cordic_done;

  // ===========================================================================
  // Shift-add multiplier, one multiplier bit a cycle
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mul_busy_r <= 1'b0;
    end else if (flush) begin
      mul_busy_r <= 1'b0;
    end else if (mul_start) begin
      mul_busy_r <= 1'b1;
    end else if (mul_busy_r && mul_b_r == '0) begin
      mul_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mul_start) begin
      mul_a_r   <= PROD_W'(mul_a_in);
      mul_b_r   <= mul_b_in;
      mul_neg_r <= mul_neg_in;
      mul_acc_r <= '0;
    end else if (mul_busy_r && mul_b_r != '0) begin
      if (mul_b_r[0]) begin
        mul_acc_r <= mul_acc_r + mul_a_r;
      end
      mul_a_r <= mul_a_r <<< 1;
      mul_b_r <= mul_b_r >> 1;
    end
  end

  assign mul_done = mul_busy_r && mul_b_r == '0;
  assign product  = mul_neg_r ? -mul_acc_r : mul_acc_r;

  // ===========================================================================
  // Iterative CORDIC, one iteration a cycle
  // ===========================================================================
  logic signed [CORDIC_W-1:0] x_shift;
  logic signed [CORDIC_W-1:0] y_shift;
  logic                       rotate_up;
  logic                       pre_flip;
  logic signed [     Z_W-1:0] pre_z;

  always_comb begin
    x_shift   = x_r >>> iter_r;
    y_shift   = y_r >>> iter_r;
    rotate_up = vector_r ? y_r[CORDIC_W-1] : !z_r[Z_W-1];

    // rotation turns by 180 degrees outside [-90, 90); vectoring when x < 0
    if (cordic_vector) begin
      pre_flip = cordic_x_in[CORDIC_W-1];
      pre_z    = pre_flip ? Z_W'(1 << (Z_W - 1)) : '0;
    end else begin
      pre_flip = cordic_z_in[Z_W-1] != cordic_z_in[Z_W-2];
      pre_z    = pre_flip ? cordic_z_in + Z_W'(1 << (Z_W - 1)) : cordic_z_in;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cordic_busy_r <= 1'b0;
    end else if (flush) begin
      cordic_busy_r <= 1'b0;
    end else if (cordic_start) begin
      cordic_busy_r <= 1'b1;
    end else if (cordic_busy_r && iter_r == ITER_W'(ITERS - 1)) begin
      cordic_busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cordic_start) begin
      x_r      <= pre_flip ? -cordic_x_in : cordic_x_in;
      y_r      <= pre_flip ? -cordic_y_in : cordic_y_in;
      z_r      <= pre_z;
      iter_r   <= '0;
      vector_r <= cordic_vector;
    end else if (cordic_busy_r) begin
      if (rotate_up) begin
        x_r <= x_r - y_shift;
        y_r <= y_r + x_shift;
        z_r <= z_r - ATAN[iter_r];
      end else begin
        x_r <= x_r + y_shift;
        y_r <= y_r - x_shift;
        z_r <= z_r + ATAN[iter_r];
      end
      iter_r <= iter_r + 1'b1;
    end
  end

  assign cordic_done = cordic_busy_r && iter_r == ITER_W'(ITERS - 1);

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  // Each step starts its multiply or CORDIC on entry and moves on when done.
  logic signed [PROD_W-1:0] rounded8;
  logic signed [PROD_W-1:0] rounded22;
  logic signed [PROD_W-1:0] lever_sum;
  logic        [PROD_W-1:0] speed_raw;
  ctx_t                     start_ctx;

  always_comb begin
    start_ctx     = i_ctx[i_ego_start_tag];
    rounded8      = (product + PROD_W'(128)) >>> 8;
    rounded22     = (product + PROD_W'(1 << 21)) >>> 22;
    lever_sum     = PROD_W'(can_speed_r) - lever_y_r;
    speed_raw     = PROD_W'(rounded22);

    state_nxt     = state_r;
    mul_start     = 1'b0;
    mul_a_in      = MUL_A_W'(yaw_r);
    mul_b_in      = '0;
    mul_neg_in    = 1'b0;
    cordic_start  = 1'b0;
    cordic_vector = 1'b0;
    cordic_x_in   = '0;
    cordic_y_in   = '0;
    cordic_z_in   = '0;

    case (state_r)
      ST_IDLE: begin
        if (i_ego_start_valid) begin
          state_nxt = ST_AGE;
        end
      end

      ST_AGE: begin
        state_nxt = ST_FRESH;
      end

      // omega * m_y, magnitude times sign
      ST_FRESH: begin
        mul_start  = 1'b1;
        mul_a_in   = MUL_A_W'(yaw_r);
        mul_b_in   = MUL_B_W'(mount_y_r[15] ? -17'(mount_y_r) : 17'(mount_y_r));
        mul_neg_in = mount_y_r[15];
        state_nxt  = ST_LEVER_Y;
      end

      ST_LEVER_Y: begin
        if (mul_done) begin
          mul_start  = 1'b1;
          mul_a_in   = MUL_A_W'(yaw_r);
          mul_b_in   = MUL_B_W'(mount_x_r[15] ? -17'(mount_x_r) : 17'(mount_x_r));
          mul_neg_in = mount_x_r[15];
          state_nxt  = ST_LEVER_X;
        end
      end

      ST_LEVER_X: begin
        if (mul_done) begin
          state_nxt = ST_LEVER;
        end
      end

      // u = (v_c - omega m_y, omega m_x), turned by -gamma
      ST_LEVER: begin
        cordic_start  = 1'b1;
        cordic_vector = 1'b0;
        cordic_x_in   = CORDIC_W'(mount_vx_r) <<< GUARD;
        cordic_y_in   = CORDIC_W'(mount_vy_r) <<< GUARD;
        cordic_z_in   = -Z_W'({mount_yaw_r, 8'b0});
        state_nxt     = ST_ROTATE;
      end

      ST_ROTATE: begin
        if (cordic_done) begin
          state_nxt = ST_COMP_X;
        end
      end

      ST_COMP_X: begin
        if (!mul_busy_r) begin
          mul_start = 1'b1;
          mul_a_in  = x_r;
          mul_b_in  = GAIN_COMP;
        end
        if (mul_done) begin
          mul_start = 1'b1;
          mul_a_in  = y_r;
          mul_b_in  = GAIN_COMP;
          state_nxt = ST_COMP_Y;
        end
      end

      ST_COMP_Y: begin
        if (mul_done) begin
          state_nxt = ST_PREDICT;
        end
      end

      ST_PREDICT: begin
        state_nxt = ST_FIT_START;
      end

      ST_FIT_START: begin
        state_nxt = ST_FIT;
      end

      ST_FIT: begin
        if (fit_done) begin
          state_nxt = ST_SELECT;
        end
      end

      ST_SELECT: begin
        state_nxt = ST_GATE;
      end

      ST_GATE: begin
        state_nxt = ST_JUDGE;
      end

      ST_JUDGE: begin
        cordic_start  = 1'b1;
        cordic_vector = 1'b1;
        cordic_x_in   = CORDIC_W'(vx_r) <<< GUARD;
        cordic_y_in   = CORDIC_W'(vy_r) <<< GUARD;
        state_nxt     = ST_VECTOR;
      end

      ST_VECTOR: begin
        if (cordic_done) begin
          state_nxt = ST_COMP_S;
        end
      end

      ST_COMP_S: begin
        if (!mul_busy_r) begin
          mul_start = 1'b1;
          mul_a_in  = x_r;
          mul_b_in  = GAIN_COMP;
        end
        if (mul_done) begin
          state_nxt = ST_DONE;
        end
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase

    if (flush) begin
      state_nxt    = ST_IDLE;
      mul_start    = 1'b0;
      cordic_start = 1'b0;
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
      can_speed_r <= sat_vel(PROD_W'($signed(i_can_speed)));
      yaw_r       <= sat_vel(PROD_W'($signed(i_can_yaw)));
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
      speed_age_r <= AGE_W'(time_r) - AGE_W'(speed_ts_r);
      yaw_age_r   <= AGE_W'(time_r) - AGE_W'(yaw_ts_r);
      prev_age_r  <= AGE_W'(time_r) - AGE_W'(prev_time_r);
    end

    // a borrow out of the age means a timestamp in the future
    if (state_r == ST_FRESH) begin
      speed_fresh_r <= !speed_age_r[AGE_W-1] && speed_age_r[TIME_W-1:0] <= TIME_W'(max_age_r);
      yaw_fresh_r <= !yaw_age_r[AGE_W-1] && yaw_age_r[TIME_W-1:0] <= TIME_W'(max_age_r);
      prev_ok_r     <= prev_valid_r && !prev_age_r[AGE_W-1] &&
          prev_age_r[TIME_W-1:0] <= TIME_W'(max_age_r);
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

    // jump gate grows at the acceleration limit
    if (state_r == ST_PREDICT) begin
      jump_step_r <= STEP_W'(age_units_r) * STEP_W'(ACC_STEP);
      ref_x_r     <= round_to_q8(can_vx_r);
      ref_y_r     <= round_to_q8(can_vy_r);
    end
    if (state_r == ST_FIT_START) begin
      jump_limit_r <= LIMIT_W'(JUMP_GATE) + LIMIT_W'(jump_step_r);
    end

    // prediction from CAN, else from the last good result
    if (state_r == ST_PREDICT) begin
      pred_r <= can_fresh || prev_ok_r;
      if (can_fresh) begin
        vx10_r <= round6(can_vx_r);
        vy10_r <= round6(can_vy_r);
      end else begin
        vx10_r <= round6(prev_vx_r);
        vy10_r <= round6(prev_vy_r);
      end
    end

    // result velocity and the distance of the fit from CAN
    if (state_r == ST_SELECT) begin
      vx_r         <= fit_valid ? fit_vx : can_vx_r;
      vy_r         <= fit_valid ? fit_vy : can_vy_r;
      can_diff_x_r <= abs_diff(fit_vx, can_vx_r);
      can_diff_y_r <= abs_diff(fit_vy, can_vy_r);
    end

    if (state_r == ST_GATE) begin
      disagree_r <= fit_valid && can_fresh && can_diff_x_r + can_diff_y_r > DIFF_W'({gate_r, 8'b0});
      prev_diff_x_r <= abs_diff(vx_r, prev_vx_r);
      prev_diff_y_r <= abs_diff(vy_r, prev_vy_r);
    end

    if (state_r == ST_JUDGE) begin
      jump_r <= !can_fresh && prev_valid_r && prev_diff_x_r + prev_diff_y_r > jump_limit_r;
    end

    if (state_r == ST_LEVER_Y && mul_done) begin
      lever_y_r <= rounded8;
    end

    // saturated lever-arm velocity, registered ahead of the CORDIC
    if (state_r == ST_LEVER_X && mul_done) begin
      mount_vx_r <= sat_vel(lever_sum);
      mount_vy_r <= sat_vel(rounded8);
    end

    if (state_r == ST_COMP_Y && mul_done) begin
      can_vy_r <= sat_vel(rounded22);
    end
    if (state_r == ST_COMP_X && mul_done) begin
      can_vx_r <= sat_vel(rounded22);
    end

    if (state_r == ST_COMP_S && mul_done) begin
      speed_r <= speed_raw >= PROD_W'(2 ** VEL_W - 1) ? '1 : VEL_W'(speed_raw);
    end
  end

  // ===========================================================================
  // Radar fit
  // ===========================================================================

  assign can_fresh = speed_fresh_r && yaw_fresh_r;
  assign fit_start = state_r == ST_FIT_START && !flush;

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
      .i_ref_valid  (can_fresh),
      .i_ref_x      (ref_x_r),
      .i_ref_y      (ref_y_r),
      .i_gate       (gate_r),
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
  ego_t                  ego_r;
  logic                  ego_valid_r;
  logic                  good;
  logic                  in_range;
  logic signed [Z_W-1:0] heading_rounded;

  logic        [    2:0] inlier_bucket;

  always_comb begin
    good            = (fit_valid || can_fresh) && !disagree_r && !jump_r;
    in_range        = speed_r >= VEL_W'(SPEED_MIN) && speed_r <= VEL_W'(SPEED_MAX);
    heading_rounded = (z_r + Z_W'(128)) >>> 8;
    inlier_bucket   = (fit_inliers >= CNT_W'(112)) ? 3'd7 : fit_inliers[6:4];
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
        ego_r.speed                 <= speed_r;
        ego_r.heading               <= heading_rounded[15:0];
        ego_r.yaw                   <= yaw_fresh_r ? yaw_r : '0;
        ego_r.health                <= '0;
        ego_r.health[H_GOOD]        <= good;
        ego_r.health[H_IN_RANGE]    <= in_range;
        ego_r.health[H_SPEED_FRESH] <= speed_fresh_r;
        ego_r.health[H_YAW_FRESH]   <= yaw_fresh_r;
        ego_r.health[H_SRC_CAN]     <= !fit_valid;
        ego_r.health[H_SRC_RADAR]   <= fit_valid;
        ego_r.health[H_YAW_HELD]    <= !yaw_fresh_r;
        ego_r.health[H_FIT_VALID]   <= fit_valid;
        ego_r.health[H_DISAGREE]    <= disagree_r;
        ego_r.health[H_JUMP]        <= jump_r;
        ego_r.health[H_PRED_CAN]    <= can_fresh;
        ego_r.health[H_PRED_PREV]   <= !can_fresh && prev_ok_r;
        ego_r.health[H_INLIERS+:3]  <= inlier_bucket;
        ego_r.good                  <= good;
        ego_r.in_range              <= in_range;
      end
    end
  end

  // the last good result predicts and gates the next frames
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
      prev_vx_r   <= vx_r;
      prev_vy_r   <= vy_r;
      prev_time_r <= time_r;
    end
  end

  assign o_ego_valid = ego_valid_r;
  assign o_ego       = ego_r;
  assign o_det_ready = det_ready_r;
  assign o_idle      = state_r == ST_IDLE && !mul_busy_r && !cordic_busy_r && prep_idle && fit_idle;

  logic unused;
  assign unused = ^{det_rdata[DET_W-1:DOP_W+32], i_det.tag, i_det.last, start_ctx,
                    heading_rounded[Z_W-1:16], speed_raw[PROD_W-1:VEL_W], i_can_speed[31:VEL_W],
                    i_can_yaw[31:VEL_W], fit_usable};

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

  // health is never good while fresh CAN and a valid fit differ beyond the gate
  a_good_agrees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_DONE && good && fit_valid && can_fresh |->
                   abs_diff(
      fit_vx, can_vx_r
  ) + abs_diff(
      fit_vy, can_vy_r
  ) <= DIFF_W'({gate_r, 8'b0}));

  // a radar-only result never jumps beyond the acceleration limit
  a_good_no_jump :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_DONE && good && !can_fresh && prev_valid_r |->
                   abs_diff(
      vx_r, prev_vx_r
  ) + abs_diff(
      vy_r, prev_vy_r
  ) <= jump_limit_r);

  a_stale_yaw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ego_valid && !o_ego.health[H_YAW_FRESH] |-> o_ego.yaw == '0);

  a_no_lost_detection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_det_valid && o_det_ready |-> !det_count_r[DET_ADDR_W]);
`endif

endmodule
