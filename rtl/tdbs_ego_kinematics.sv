// =============================================================================
// tdbs_ego_kinematics.sv : CAN velocity, radar yaw rate, speed and heading
// =============================================================================

module tdbs_ego_kinematics
  import tdbs_ego_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic signed [     15:0] i_mount_x,
    input  logic signed [     15:0] i_mount_y,
    input  logic        [     15:0] i_mount_yaw,
    input  logic                    i_can_start,
    input  logic signed [VEL_W-1:0] i_can_speed,
    input  logic signed [VEL_W-1:0] i_can_yaw,
    output logic                    o_can_done,
    output logic signed [VEL_W-1:0] o_can_vx,
    output logic signed [VEL_W-1:0] o_can_vy,
    output logic        [VEL_W-1:0] o_can_speed,
    output logic        [     15:0] o_can_heading,
    input  logic                    i_result_start,
    input  logic signed [VEL_W-1:0] i_vx,
    input  logic signed [VEL_W-1:0] i_vy,
    input  logic                    i_yaw_fresh,
    input  logic                    i_radar_yaw_ok,
    output logic                    o_result_done,
    output logic        [VEL_W-1:0] o_speed,
    output logic        [     15:0] o_heading,
    output logic signed [VEL_W-1:0] o_radar_yaw,
    output logic signed [FWD_W-1:0] o_forward,
    output logic                    o_idle
);

  localparam int CORDIC_W = 30;
  localparam int Z_W = 24;
  localparam int ITERS = 20;
  localparam int GUARD = 4;
  localparam int MUL_A_W = CORDIC_W;
  localparam int MUL_B_W = 18;
  localparam int PROD_W = MUL_A_W + MUL_B_W;
  localparam int MOUNT_W = 16;
  localparam int YAW_NUM_W = VEL_W;
  localparam int YAW_QUO_W = VEL_W - 1;

  // round(2^18 / K_20)
  localparam logic [MUL_B_W-1:0] GAIN_COMP = MUL_B_W'(159188);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_LEVER_Y,
    ST_LEVER_X,
    ST_LEVER,
    ST_ROTATE,
    ST_COMP_X,
    ST_COMP_X_WAIT,
    ST_COMP_Y_WAIT,
    ST_CAN_VECTOR,
    ST_CAN_VECTOR_WAIT,
    ST_CAN_COMP_S,
    ST_CAN_COMP_S_WAIT,
    ST_YAW_ROTATE,
    ST_YAW_COMP,
    ST_YAW_COMP_WAIT,
    ST_YAW_DIVIDE,
    ST_FWD_COMP_WAIT,
    ST_VECTOR,
    ST_COMP_S,
    ST_COMP_S_WAIT,
    ST_YAW_WAIT,
    ST_FWD_LEVER,
    ST_FWD_LEVER_WAIT
  } state_e;

  function automatic logic signed [VEL_W-1:0] sat_vel(input logic signed [PROD_W-1:0] value);
    if (value > PROD_W'(2 ** (VEL_W - 1) - 1)) begin
      return VEL_W'(2 ** (VEL_W - 1) - 1);
    end
    if (value < -PROD_W'(2 ** (VEL_W - 1))) begin
      return VEL_W'(-(2 ** (VEL_W - 1)));
    end
    return VEL_W'(value);
  endfunction

  function automatic logic [MUL_B_W-1:0] magnitude(input logic signed [MOUNT_W-1:0] value);
    return MUL_B_W'(value[MOUNT_W-1] ? -(MOUNT_W + 1)'(value) : (MOUNT_W + 1)'(value));
  endfunction

  state_e                     state_r;
  state_e                     state_nxt;

  // ===========================================================================
  // Multiplier and CORDIC
  // ===========================================================================
  logic                       mul_start;
  logic signed [ MUL_A_W-1:0] mul_a;
  logic        [ MUL_B_W-1:0] mul_b;
  logic                       mul_neg;
  logic                       mul_busy;
  logic                       mul_done;
  logic signed [  PROD_W-1:0] product;
  logic                       cordic_start;
  logic                       cordic_vector;
  logic signed [CORDIC_W-1:0] cordic_x_in;
  logic signed [CORDIC_W-1:0] cordic_y_in;
  logic signed [     Z_W-1:0] cordic_z_in;
  logic                       cordic_busy;
  logic                       cordic_done;
  logic signed [CORDIC_W-1:0] cordic_x;
  logic signed [CORDIC_W-1:0] cordic_y;
  logic signed [     Z_W-1:0] cordic_z;

  tdbs_ego_mul #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_flush  (i_flush),
      .i_start  (mul_start),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .i_neg    (mul_neg),
      .o_busy   (mul_busy),
      .o_done   (mul_done),
      .o_product(product)
  );

  tdbs_ego_cordic #(
      .CORDIC_W(CORDIC_W),
      .Z_W     (Z_W),
      .ITERS   (ITERS)
  ) u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_flush (i_flush),
      .i_start (cordic_start),
      .i_vector(cordic_vector),
      .i_x     (cordic_x_in),
      .i_y     (cordic_y_in),
      .i_z     (cordic_z_in),
      .o_busy  (cordic_busy),
      .o_done  (cordic_done),
      .o_x     (cordic_x),
      .o_y     (cordic_y),
      .o_z     (cordic_z)
  );

  // ===========================================================================
  // Yaw-rate divider
  // ===========================================================================
  logic signed [    VEL_W-1:0] lateral_r;
  logic        [YAW_NUM_W-1:0] lateral_mag;
  logic        [  MOUNT_W-1:0] mount_x_mag;
  logic                        div_start;
  logic                        div_ready;
  logic                        div_valid;
  logic                        div_zero;
  logic        [YAW_QUO_W-1:0] quotient;
  logic        [YAW_QUO_W-1:0] yaw_mag_r;
  logic                        yaw_seen_r;

  assign lateral_mag = lateral_r[VEL_W-1] ? YAW_NUM_W'(-lateral_r) : YAW_NUM_W'(lateral_r);
  assign mount_x_mag = MOUNT_W'(magnitude(i_mount_x));
  assign div_start   = state_r == ST_YAW_DIVIDE && !i_flush;

  // |omega| = floor(256 |u_y| / |m_x|), all ones on overflow
  tdbs_div_iter #(
      .NUM_W(YAW_NUM_W),
      .DEN_W(MOUNT_W),
      .QUO_W(YAW_QUO_W),
      .FRAC (8)
  ) u_yaw_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (div_start),
      .o_ready   (div_ready),
      .i_num     (lateral_mag),
      .i_den     (mount_x_mag),
      .o_valid   (div_valid),
      .i_ready   (1'b1),
      .o_quo     (quotient),
      .o_div_zero(div_zero)
  );

  always_ff @(posedge i_clk) begin
    if (div_valid) begin
      yaw_mag_r <= quotient;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      yaw_seen_r <= 1'b0;
    end else if (div_start || i_flush) begin
      yaw_seen_r <= 1'b0;
    end else if (div_valid) begin
      yaw_seen_r <= 1'b1;
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  // Each multiply and CORDIC run is started once, by the state before the one
  // that waits for it.
  logic signed [PROD_W-1:0] rounded8;
  logic signed [PROD_W-1:0] rounded22;
  logic signed [PROD_W-1:0] lever_y_r;
  logic signed [VEL_W-1:0] mount_vx_r;
  logic signed [VEL_W-1:0] mount_vy_r;
  logic signed [VEL_W-1:0] result_yaw;
  logic signed [CORDIC_W-1:0] forward_raw_r;
  logic signed [VEL_W-1:0] can_vx_r;
  logic signed [VEL_W-1:0] can_vy_r;

  always_comb begin
    rounded8      = (product + PROD_W'(128)) >>> 8;
    rounded22     = (product + PROD_W'(1 << 21)) >>> 22;

    state_nxt     = state_r;
    mul_start     = 1'b0;
    mul_a         = MUL_A_W'(i_can_yaw);
    mul_b         = GAIN_COMP;
    mul_neg       = 1'b0;
    cordic_start  = 1'b0;
    cordic_vector = 1'b0;
    cordic_x_in   = '0;
    cordic_y_in   = '0;
    cordic_z_in   = '0;

    case (state_r)
      // CAN starts with omega * m_y, the result with the turn by +gamma. The
      // operands do not wait for the starts, which arrive late from the
      // sequencer and its flush, so a start only enables the loads.
      ST_IDLE: begin
        mul_b       = magnitude(i_mount_y);
        mul_neg     = i_mount_y[MOUNT_W-1];
        cordic_x_in = CORDIC_W'(i_vx) <<< GUARD;
        cordic_y_in = CORDIC_W'(i_vy) <<< GUARD;
        cordic_z_in = Z_W'({i_mount_yaw, 8'b0});
        if (i_can_start) begin
          mul_start = 1'b1;
          state_nxt = ST_LEVER_Y;
        end else if (i_result_start) begin
          cordic_start = 1'b1;
          state_nxt    = ST_YAW_ROTATE;
        end
      end

      ST_LEVER_Y: begin
        if (mul_done) begin
          mul_start = 1'b1;
          mul_b     = magnitude(i_mount_x);
          mul_neg   = i_mount_x[MOUNT_W-1];
          state_nxt = ST_LEVER_X;
        end
      end

      ST_LEVER_X: begin
        if (mul_done) begin
          state_nxt = ST_LEVER;
        end
      end

      // u = (v_c - omega m_y, omega m_x), turned by -gamma
      ST_LEVER: begin
        cordic_start = 1'b1;
        cordic_x_in  = CORDIC_W'(mount_vx_r) <<< GUARD;
        cordic_y_in  = CORDIC_W'(mount_vy_r) <<< GUARD;
        cordic_z_in  = -Z_W'({i_mount_yaw, 8'b0});
        state_nxt    = ST_ROTATE;
      end

      ST_ROTATE: begin
        if (cordic_done) begin
          state_nxt = ST_COMP_X;
        end
      end

      ST_COMP_X: begin
        mul_start = 1'b1;
        mul_a     = cordic_x;
        state_nxt = ST_COMP_X_WAIT;
      end

      ST_COMP_X_WAIT: begin
        if (mul_done) begin
          mul_start = 1'b1;
          mul_a     = cordic_y;
          state_nxt = ST_COMP_Y_WAIT;
        end
      end

      ST_COMP_Y_WAIT: begin
        if (mul_done) begin
          state_nxt = ST_CAN_VECTOR;
        end
      end

      // speed and heading of the CAN velocity, for the grid pose
      ST_CAN_VECTOR: begin
        cordic_start  = 1'b1;
        cordic_vector = 1'b1;
        cordic_x_in   = CORDIC_W'(can_vx_r) <<< GUARD;
        cordic_y_in   = CORDIC_W'(can_vy_r) <<< GUARD;
        state_nxt     = ST_CAN_VECTOR_WAIT;
      end

      ST_CAN_VECTOR_WAIT: begin
        if (cordic_done) begin
          state_nxt = ST_CAN_COMP_S;
        end
      end

      ST_CAN_COMP_S: begin
        mul_start = 1'b1;
        mul_a     = cordic_x;
        state_nxt = ST_CAN_COMP_S_WAIT;
      end

      ST_CAN_COMP_S_WAIT: begin
        if (mul_done) begin
          state_nxt = ST_IDLE;
        end
      end

      // fit velocity turned into the vehicle frame by +gamma
      ST_YAW_ROTATE: begin
        if (cordic_done) begin
          state_nxt = ST_YAW_COMP;
        end
      end

      // the multiplier takes y before the vectoring overwrites it
      ST_YAW_COMP: begin
        mul_start     = 1'b1;
        mul_a         = cordic_y;
        cordic_start  = 1'b1;
        cordic_vector = 1'b1;
        cordic_x_in   = CORDIC_W'(i_vx) <<< GUARD;
        cordic_y_in   = CORDIC_W'(i_vy) <<< GUARD;
        state_nxt     = ST_YAW_COMP_WAIT;
      end

      ST_YAW_COMP_WAIT: begin
        if (mul_done) begin
          mul_start = 1'b1;
          mul_a     = forward_raw_r;
          state_nxt = ST_YAW_DIVIDE;
        end
      end

      ST_YAW_DIVIDE: begin
        state_nxt = ST_FWD_COMP_WAIT;
      end

      ST_FWD_COMP_WAIT: begin
        if (mul_done) begin
          state_nxt = ST_VECTOR;
        end
      end

      // the vectoring may have ended while the multiplier finished
      ST_VECTOR: begin
        if (cordic_done || !cordic_busy) begin
          state_nxt = ST_COMP_S;
        end
      end

      ST_COMP_S: begin
        mul_start = 1'b1;
        mul_a     = cordic_x;
        state_nxt = ST_COMP_S_WAIT;
      end

      ST_COMP_S_WAIT: begin
        if (mul_done) begin
          state_nxt = ST_YAW_WAIT;
        end
      end

      ST_YAW_WAIT: begin
        if (yaw_seen_r) begin
          state_nxt = ST_FWD_LEVER;
        end
      end

      // forward speed back at the reference point with the result's yaw rate
      ST_FWD_LEVER: begin
        mul_start = 1'b1;
        mul_a     = MUL_A_W'(result_yaw);
        mul_b     = magnitude(i_mount_y);
        mul_neg   = i_mount_y[MOUNT_W-1];
        state_nxt = ST_FWD_LEVER_WAIT;
      end

      ST_FWD_LEVER_WAIT: begin
        if (mul_done) begin
          state_nxt = ST_IDLE;
        end
      end

      default: begin
        state_nxt = ST_IDLE;
      end
    endcase

    if (i_flush) begin
      state_nxt    = ST_IDLE;
      mul_start    = 1'b0;
      cordic_start = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // ===========================================================================
  // Results
  // ===========================================================================
  logic signed [PROD_W-1:0] lever_sum;
  logic        [PROD_W-1:0] speed_raw;
  logic signed [   Z_W-1:0] heading_rounded;
  logic        [ VEL_W-1:0] speed_sat;
  logic        [ VEL_W-1:0] can_speed_r;
  logic        [      15:0] can_heading_r;
  logic        [ VEL_W-1:0] speed_r;
  logic        [      15:0] heading_r;
  logic signed [ VEL_W-1:0] radar_yaw;
  logic signed [ VEL_W-1:0] forward_x_r;
  logic signed [ FWD_W-1:0] forward_r;

  always_comb begin
    lever_sum = PROD_W'(i_can_speed) - lever_y_r;
    speed_raw = PROD_W'(rounded22);
    speed_sat = speed_raw >= PROD_W'(2 ** VEL_W - 1) ? '1 : VEL_W'(speed_raw);
    heading_rounded = (cordic_z + Z_W'(128)) >>> 8;
    radar_yaw       = (lateral_r[VEL_W-1] != i_mount_x[MOUNT_W-1]) ? -VEL_W'(yaw_mag_r) :
        VEL_W'(yaw_mag_r);
    if (i_yaw_fresh) begin
      result_yaw = i_can_yaw;
    end else if (i_radar_yaw_ok) begin
      result_yaw = radar_yaw;
    end else begin
      result_yaw = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_LEVER_Y && mul_done) begin
      lever_y_r <= rounded8;
    end

    // saturated lever-arm velocity, registered ahead of the CORDIC
    if (state_r == ST_LEVER_X && mul_done) begin
      mount_vx_r <= sat_vel(lever_sum);
      mount_vy_r <= sat_vel(rounded8);
    end

    if (state_r == ST_COMP_X_WAIT && mul_done) begin
      can_vx_r <= sat_vel(rounded22);
    end
    if (state_r == ST_COMP_Y_WAIT && mul_done) begin
      can_vy_r <= sat_vel(rounded22);
    end

    if (state_r == ST_YAW_COMP_WAIT && mul_done) begin
      lateral_r <= sat_vel(rounded22);
    end

    // x of the turn is kept before the vectoring reuses the CORDIC
    if (state_r == ST_YAW_COMP) begin
      forward_raw_r <= cordic_x;
    end
    if (state_r == ST_FWD_COMP_WAIT && mul_done) begin
      forward_x_r <= sat_vel(rounded22);
    end
    if (state_r == ST_FWD_LEVER_WAIT && mul_done) begin
      forward_r <= FWD_W'(forward_x_r) + FWD_W'(rounded8);
    end

    if (state_r == ST_CAN_COMP_S_WAIT && mul_done) begin
      can_speed_r   <= speed_sat;
      can_heading_r <= heading_rounded[15:0];
    end
    if (state_r == ST_COMP_S_WAIT && mul_done) begin
      speed_r   <= speed_sat;
      heading_r <= heading_rounded[15:0];
    end
  end

  assign o_can_done    = state_r == ST_CAN_COMP_S_WAIT && mul_done && !i_flush;
  assign o_can_vx      = can_vx_r;
  assign o_can_vy      = can_vy_r;
  assign o_can_speed   = can_speed_r;
  assign o_can_heading = can_heading_r;
  assign o_result_done = state_r == ST_FWD_LEVER_WAIT && mul_done && !i_flush;
  assign o_speed       = speed_r;
  assign o_heading     = heading_r;
  assign o_radar_yaw   = radar_yaw;
  assign o_forward     = forward_r;
  assign o_idle        = state_r == ST_IDLE && !mul_busy && !cordic_busy && div_ready;

  logic unused;
  assign unused = ^{div_zero, heading_rounded[Z_W-1:16], speed_raw[PROD_W-1:VEL_W]};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_can_start && i_result_start));

  a_request_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_can_start || i_result_start) && !i_flush |-> state_r == ST_IDLE);

  a_divider_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_start |-> div_ready);
`endif

endmodule
