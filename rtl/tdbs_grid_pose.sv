// =============================================================================
// tdbs_grid_pose.sv : sensor pose integration in the world frame
// =============================================================================

// Positions are kept modulo 256 cells (Q.16 in 24 bits). The window shift of
// a frame is taken from the fraction and the full displacement, so a jump of
// 256 cells or more is still seen as one.
module tdbs_grid_pose
  import tdbs_pkg::*;
#(
    parameter int unsigned ROT_W  = 30,
    parameter int unsigned DIST_W = 28
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_abort,
    input  logic                     i_start,
    input  logic                     i_first,
    input  logic        [TIME_W-1:0] i_time,
    input  logic        [      23:0] i_speed,
    input  logic        [      15:0] i_heading,
    input  logic signed [      23:0] i_yaw,
    input  logic signed [      15:0] i_mount_x,
    input  logic signed [      15:0] i_mount_y,
    input  logic        [      15:0] i_mount_yaw,
    output logic                     o_rot_valid,
    output logic        [DIST_W-1:0] o_rot_dist,
    output logic        [      15:0] o_rot_heading,
    input  logic                     i_rot_valid,
    input  logic signed [ ROT_W-1:0] i_rot_x,
    input  logic signed [ ROT_W-1:0] i_rot_y,
    output logic                     o_done,
    output logic                     o_busy,
    output logic        [      15:0] o_pos_x,
    output logic        [      15:0] o_pos_y,
    output logic        [      23:0] o_phi,
    output logic                     o_clear,
    output logic        [       7:0] o_old_origin_x,
    output logic        [       7:0] o_old_origin_y,
    output logic signed [       9:0] o_shift_x,
    output logic signed [       9:0] o_shift_y
);

  localparam int unsigned MUL_A_W = 33;
  localparam int unsigned MUL_B_W = 25;
  localparam int unsigned MUL_P_W = MUL_A_W + MUL_B_W;
  localparam int unsigned DT_W = 30;
  localparam int unsigned TAU_W = 25;

  // ns to Q0.24 s, and rad to 24-bit turns
  localparam logic [MUL_B_W-1:0] NS_TO_TAU = MUL_B_W'(18014399);
  localparam logic [MUL_B_W-1:0] RAD_TO_TURN = MUL_B_W'(2670177);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_FIRST,
    ST_DIFF,
    ST_ISSUE,
    ST_WAIT,
    ST_ROT,
    ST_ROT_WAIT,
    ST_APPLY
  } state_e;

  typedef enum logic [1:0] {
    STEP_TAU,
    STEP_DIST,
    STEP_YAW,
    STEP_TURN
  } step_e;

  // ===========================================================================
  // State
  // ===========================================================================
  state_e                    state_r;
  state_e                    state_nxt;
  step_e                     step_r;
  step_e                     step_nxt;
  logic                      done_r;
  logic                      done_nxt;

  logic        [ TIME_W-1:0] time_prev_r;
  logic        [ TIME_W-1:0] time_prev_nxt;
  logic        [ TIME_W-1:0] time_now_r;
  logic        [ TIME_W-1:0] time_now_nxt;
  logic        [   TIME_W:0] diff;
  logic        [   DT_W-1:0] dt_r;
  logic        [   DT_W-1:0] dt_nxt;
  logic        [  TAU_W-1:0] tau_r;
  logic        [  TAU_W-1:0] tau_nxt;
  logic        [ DIST_W-1:0] dist_r;
  logic        [ DIST_W-1:0] dist_nxt;
  logic signed [MUL_A_W-1:0] yaw_tau_r;
  logic signed [MUL_A_W-1:0] yaw_tau_nxt;
  logic        [       23:0] turn_r;
  logic        [       23:0] turn_nxt;
  logic        [       23:0] speed_r;
  logic        [       23:0] speed_nxt;
  logic        [       26:0] speed5;
  logic        [       15:0] heading_r;
  logic        [       15:0] heading_nxt;
  logic signed [       23:0] yaw_r;
  logic signed [       23:0] yaw_nxt;
  logic signed [       15:0] mount_x_r;
  logic signed [       15:0] mount_x_nxt;
  logic signed [       15:0] mount_y_r;
  logic signed [       15:0] mount_y_nxt;
  logic        [       15:0] mount_yaw_r;
  logic        [       15:0] mount_yaw_nxt;
  logic signed [  ROT_W-1:0] delta_x_r;
  logic signed [  ROT_W-1:0] delta_x_nxt;
  logic signed [  ROT_W-1:0] delta_y_r;
  logic signed [  ROT_W-1:0] delta_y_nxt;

  logic        [       23:0] pos_x_r;
  logic        [       23:0] pos_x_nxt;
  logic        [       23:0] pos_y_r;
  logic        [       23:0] pos_y_nxt;
  logic        [       23:0] phi_r;
  logic        [       23:0] phi_nxt;
  logic                      clear_r;
  logic                      clear_nxt;
  logic        [        7:0] old_origin_x_r;
  logic        [        7:0] old_origin_x_nxt;
  logic        [        7:0] old_origin_y_r;
  logic        [        7:0] old_origin_y_nxt;
  logic signed [        9:0] shift_x_r;
  logic signed [        9:0] shift_x_nxt;
  logic signed [        9:0] shift_y_r;
  logic signed [        9:0] shift_y_nxt;

  // multiplier
  logic                      mul_start;
  logic signed [MUL_A_W-1:0] mul_a;
  logic        [MUL_B_W-1:0] mul_b;
  logic                      mul_busy;
  logic                      mul_done;
  logic signed [MUL_P_W-1:0] mul_product;
  logic signed [MUL_P_W-1:0] product_rnd;

  // window shift
  logic signed [    ROT_W:0] frac_sum_x;
  logic signed [    ROT_W:0] frac_sum_y;
  logic signed [ ROT_W-16:0] cells_x;
  logic signed [ ROT_W-16:0] cells_y;

  // ===========================================================================
  // Shared multiplier
  // ===========================================================================
  tdbs_grid_mul_iter #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (mul_start),
      .i_a      (mul_a),
      .i_b      (mul_b),
      .o_busy   (mul_busy),
      .o_done   (mul_done),
      .o_product(mul_product)
  );

  always_comb begin
    mul_start = state_r == ST_ISSUE;
    speed5    = {3'd0, speed_r} + {1'b0, speed_r, 2'd0};
    unique case (step_r)
      STEP_TAU: begin
        mul_a = MUL_A_W'(dt_r);
        mul_b = NS_TO_TAU;
      end
      STEP_DIST: begin
        mul_a = MUL_A_W'(speed5);
        mul_b = tau_r;
      end
      STEP_YAW: begin
        mul_a = MUL_A_W'(yaw_r);
        mul_b = tau_r;
      end
      default: begin
        mul_a = yaw_tau_r;
        mul_b = RAD_TO_TURN;
      end
    endcase
  end

  // rounding of each step: rnd_30, rnd_24, rnd_16, rnd_24
  always_comb begin
    unique case (step_r)
      STEP_TAU: product_rnd = (mul_product + MUL_P_W'(1 << 29)) >>> 30;
      STEP_YAW: product_rnd = (mul_product + MUL_P_W'(1 << 15)) >>> 16;
      default:  product_rnd = (mul_product + MUL_P_W'(1 << 23)) >>> 24;
    endcase
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  always_comb begin
    state_nxt        = state_r;
    step_nxt         = step_r;
    done_nxt         = 1'b0;
    time_prev_nxt    = time_prev_r;
    time_now_nxt     = time_now_r;
    dt_nxt           = dt_r;
    tau_nxt          = tau_r;
    dist_nxt         = dist_r;
    yaw_tau_nxt      = yaw_tau_r;
    turn_nxt         = turn_r;
    speed_nxt        = speed_r;
    heading_nxt      = heading_r;
    yaw_nxt          = yaw_r;
    mount_x_nxt      = mount_x_r;
    mount_y_nxt      = mount_y_r;
    mount_yaw_nxt    = mount_yaw_r;
    delta_x_nxt      = delta_x_r;
    delta_y_nxt      = delta_y_r;
    pos_x_nxt        = pos_x_r;
    pos_y_nxt        = pos_y_r;
    phi_nxt          = phi_r;
    clear_nxt        = clear_r;
    old_origin_x_nxt = old_origin_x_r;
    old_origin_y_nxt = old_origin_y_r;
    shift_x_nxt      = shift_x_r;
    shift_y_nxt      = shift_y_r;

    frac_sum_x       = (ROT_W + 1)'($signed({1'b0, pos_x_r[15:0]})) + (ROT_W + 1)'(delta_x_r);
    frac_sum_y       = (ROT_W + 1)'($signed({1'b0, pos_y_r[15:0]})) + (ROT_W + 1)'(delta_y_r);
    cells_x          = (ROT_W - 15)'(frac_sum_x >>> 16);
    cells_y          = (ROT_W - 15)'(frac_sum_y >>> 16);
    diff             = {1'b0, time_now_r} - {1'b0, time_prev_r};

    unique case (state_r)
      // The inputs are only loaded here, so that no input port reaches the
      // pose arithmetic
      ST_IDLE: begin
        if (i_start) begin
          time_now_nxt  = i_time;
          speed_nxt     = i_speed;
          heading_nxt   = i_heading;
          yaw_nxt       = i_yaw;
          mount_x_nxt   = i_mount_x;
          mount_y_nxt   = i_mount_y;
          mount_yaw_nxt = i_mount_yaw;
          state_nxt     = i_first ? ST_FIRST : ST_DIFF;
        end
      end

      // grid start: P = 1280 * mount, phi = 256 * yaw, every cell cleared
      ST_FIRST: begin
        time_prev_nxt = time_now_r;
        pos_x_nxt     = 24'({mount_x_r, 10'd0}) + 24'({mount_x_r, 8'd0});
        pos_y_nxt     = 24'({mount_y_r, 10'd0}) + 24'({mount_y_r, 8'd0});
        phi_nxt       = {mount_yaw_r, 8'd0};
        clear_nxt     = 1'b1;
        done_nxt      = 1'b1;
        state_nxt     = ST_IDLE;
      end

      // Delta t = min(T - T_prev, 2^30 - 1), 0 when T_prev > T
      ST_DIFF: begin
        time_prev_nxt = time_now_r;
        if (diff[TIME_W]) begin
          dt_nxt = '0;
        end else if (|diff[TIME_W-1:DT_W]) begin
          dt_nxt = '1;
        end else begin
          dt_nxt = diff[DT_W-1:0];
        end
        step_nxt  = STEP_TAU;
        state_nxt = ST_ISSUE;
      end

      ST_ISSUE: begin
        state_nxt = ST_WAIT;
      end

      ST_WAIT: begin
        if (mul_done) begin
          state_nxt = ST_ISSUE;
          unique case (step_r)
            STEP_TAU: begin
              tau_nxt  = TAU_W'(product_rnd);
              step_nxt = STEP_DIST;
            end
            STEP_DIST: begin
              dist_nxt = DIST_W'(product_rnd);
              step_nxt = STEP_YAW;
            end
            STEP_YAW: begin
              yaw_tau_nxt = MUL_A_W'(product_rnd);
              step_nxt    = STEP_TURN;
            end
            default: begin
              turn_nxt  = product_rnd[23:0];
              state_nxt = ST_ROT;
            end
          endcase
        end
      end

      ST_ROT: begin
        state_nxt = ST_ROT_WAIT;
      end

      ST_ROT_WAIT: begin
        if (i_rot_valid) begin
          delta_x_nxt = i_rot_x;
          delta_y_nxt = i_rot_y;
          state_nxt   = ST_APPLY;
        end
      end

      // P moves along the velocity at the old heading, then phi turns
      default: begin
        old_origin_x_nxt = pos_x_r[23:16] ^ 8'h80;
        old_origin_y_nxt = pos_y_r[23:16] ^ 8'h80;
        shift_x_nxt      = clamp_shift(cells_x);
        shift_y_nxt      = clamp_shift(cells_y);
        pos_x_nxt        = pos_x_r + delta_x_r[23:0];
        pos_y_nxt        = pos_y_r + delta_y_r[23:0];
        phi_nxt          = phi_r + turn_r;
        clear_nxt        = 1'b0;
        done_nxt         = 1'b1;
        state_nxt        = ST_IDLE;
      end
    endcase

    if (i_abort) begin
      state_nxt = ST_IDLE;
      done_nxt  = 1'b0;
    end
  end

  // Shifts of 256 cells or more leave nothing of the old window. The arms set
  // a result instead of returning, because Verilator's coverage counts no hit
  // for an arm that ends in a return.
  function automatic logic signed [9:0] clamp_shift(input logic signed [ROT_W-16:0] cells);
    logic signed [9:0] shift;
    if (cells > (ROT_W - 15)'(256)) begin
      shift = 10'sd256;
    end else if (cells < -(ROT_W - 15)'(256)) begin
      shift = -10'sd256;
    end else begin
      shift = 10'(cells);
    end
    return shift;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      step_r  <= STEP_TAU;
      done_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      step_r  <= step_nxt;
      done_r  <= done_nxt;
    end
  end

  // Pose and frame values are written before they are read in every frame
  always_ff @(posedge i_clk) begin
    time_prev_r    <= time_prev_nxt;
    time_now_r     <= time_now_nxt;
    dt_r           <= dt_nxt;
    tau_r          <= tau_nxt;
    dist_r         <= dist_nxt;
    yaw_tau_r      <= yaw_tau_nxt;
    turn_r         <= turn_nxt;
    speed_r        <= speed_nxt;
    heading_r      <= heading_nxt;
    yaw_r          <= yaw_nxt;
    mount_x_r      <= mount_x_nxt;
    mount_y_r      <= mount_y_nxt;
    mount_yaw_r    <= mount_yaw_nxt;
    delta_x_r      <= delta_x_nxt;
    delta_y_r      <= delta_y_nxt;
    pos_x_r        <= pos_x_nxt;
    pos_y_r        <= pos_y_nxt;
    phi_r          <= phi_nxt;
    clear_r        <= clear_nxt;
    old_origin_x_r <= old_origin_x_nxt;
    old_origin_y_r <= old_origin_y_nxt;
    shift_x_r      <= shift_x_nxt;
    shift_y_r      <= shift_y_nxt;
  end

  assign o_rot_valid    = state_r == ST_ROT;
  assign o_rot_dist     = dist_r;
  assign o_rot_heading  = heading_r;
  assign o_done         = done_r;
  assign o_busy         = state_r != ST_IDLE || mul_busy;
  assign o_pos_x        = pos_x_r[23:8];
  assign o_pos_y        = pos_y_r[23:8];
  assign o_phi          = phi_r;
  assign o_clear        = clear_r;
  assign o_old_origin_x = old_origin_x_r;
  assign o_old_origin_y = old_origin_y_r;
  assign o_shift_x      = shift_x_r;
  assign o_shift_y      = shift_y_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_rot_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rot_valid |-> state_r == ST_ROT_WAIT || i_abort);

  a_tau_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_WAIT && mul_done && step_r == STEP_TAU
                   |-> product_rnd < MUL_P_W'(1 << TAU_W));

  a_dist_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_WAIT && mul_done && step_r == STEP_DIST
                   |-> product_rnd < MUL_P_W'(1 << (DIST_W - 1)));

  a_yaw_turn_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_WAIT && mul_done && step_r == STEP_YAW
                   |-> product_rnd >= -(MUL_P_W'(1) <<< (MUL_A_W - 1)) &&
                   product_rnd < (MUL_P_W'(1) <<< (MUL_A_W - 1)));

  // The window shift handed to the decay pass is clamped to one window
  a_shift_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_done && !o_clear |-> o_shift_x >= -10'sd256 && o_shift_x <= 10'sd256 &&
                   o_shift_y >= -10'sd256 && o_shift_y <= 10'sd256);

  // The old origin is the window of the pose before the move
  a_old_origin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_APPLY && !i_abort |=> o_old_origin_x == ($past(
      pos_x_r[23:16]
  ) ^ 8'h80) && o_old_origin_y == ($past(
      pos_y_r[23:16]
  ) ^ 8'h80));
`endif

endmodule
