// =============================================================================
// tdbs_ego_solve.sv : refit normal equations by Cramer's rule
// =============================================================================

module tdbs_ego_solve
  import tdbs_ego_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_start,
    input  fit_sums_t               i_sums,
    input  logic        [CNT_W-1:0] i_usable,
    output logic                    o_done,
    output logic                    o_valid,
    output logic signed [VEL_W-1:0] o_vx,
    output logic signed [VEL_W-1:0] o_vy,
    output logic                    o_idle
);

  localparam int MAG_W = 25;
  localparam int OP_W = 33;
  localparam int P_W = OP_W + MAG_W;
  localparam int DELTA_W = 48;
  localparam int NUM_W = 56;
  localparam int QUO_W = VEL_W - 1;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_LOAD,
    ST_DET,
    ST_DET_WAIT,
    ST_NUM_X,
    ST_NUM_X_WAIT,
    ST_NUM_Y,
    ST_NUM_Y_WAIT,
    ST_CHECK,
    ST_DIVIDE,
    ST_DIVIDE_WAIT,
    ST_DONE
  } state_e;

  // ===========================================================================
  // Reduced sums
  // ===========================================================================
  logic        [MAG_W-1:0] a_r;
  logic        [MAG_W-1:0] b_r;
  logic signed [ OP_W-1:0] e_r;
  logic signed [ OP_W-1:0] u_r;
  logic signed [ OP_W-1:0] v_r;
  logic                    count_ok_r;
  logic        [MAG_W-1:0] e_mag;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      a_r <= MAG_W'(i_sums.cc >> 16);
      b_r <= MAG_W'(i_sums.ss >> 6);
      e_r <= OP_W'(i_sums.cs >>> 11);
      u_r <= OP_W'(i_sums.wc >>> 9);
      v_r <= OP_W'(i_sums.ws >>> 4);
      count_ok_r <= i_sums.count >= CNT_W'(MIN_INLIERS) &&
          {i_sums.count, 2'b0} >= (CNT_W + 2)'(i_usable);
    end
  end

  assign e_mag = e_r[OP_W-1] ? MAG_W'(-e_r) : MAG_W'(e_r);

  // ===========================================================================
  // Two multipliers
  // ===========================================================================
  // Products in turn: A·B and E·E, then U·B and V·E, then V·A and U·E.
  state_e                  state_r;
  logic                    mul_start;
  logic signed [ OP_W-1:0] mul_a     [2];
  logic        [MAG_W-1:0] mul_b     [2];
  logic                    mul_neg   [2];
  logic                    mul_busy  [2];
  logic                    mul_done  [2];
  logic signed [  P_W-1:0] product   [2];

  always_comb begin
    mul_start  = 1'b0;
    mul_a[0]   = OP_W'($signed({1'b0, a_r}));
    mul_b[0]   = b_r;
    mul_neg[0] = 1'b0;
    mul_a[1]   = e_r;
    mul_b[1]   = e_mag;
    mul_neg[1] = e_r[OP_W-1];
    case (state_r)
      ST_DET: begin
        mul_start = 1'b1;
      end
      ST_NUM_X: begin
        mul_start = 1'b1;
        mul_a[0]  = u_r;
        mul_a[1]  = v_r;
      end
      ST_NUM_Y: begin
        mul_start = 1'b1;
        mul_a[0]  = v_r;
        mul_b[0]  = a_r;
        mul_a[1]  = u_r;
      end
      default: begin
      end
    endcase
  end

  for (genvar m = 0; m < 2; m++) begin : g_mul
    tdbs_ego_mul #(
        .A_W(OP_W),
        .B_W(MAG_W)
    ) u_mul (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_flush  (i_flush),
        .i_start  (mul_start),
        .i_a      (mul_a[m]),
        .i_b      (mul_b[m]),
        .i_neg    (mul_neg[m]),
        .o_busy   (mul_busy[m]),
        .o_done   (mul_done[m]),
        .o_product(product[m])
    );
  end

  // ===========================================================================
  // Determinant and numerators
  // ===========================================================================
  logic signed [  P_W-1:0] ab_r;
  logic signed [  P_W-1:0] delta_r;
  logic signed [  P_W-1:0] x_r;
  logic signed [  P_W-1:0] y_r;
  logic                    solvable_r;
  logic        [NUM_W-1:0] x_mag_r;
  logic        [NUM_W-1:0] y_mag_r;
  logic                    x_positive_r;
  logic                    y_positive_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DET_WAIT && mul_done[0]) begin
      ab_r    <= product[0];
      delta_r <= product[0] - product[1];
    end
    if (state_r == ST_NUM_X_WAIT && mul_done[0]) begin
      x_r <= product[0] - product[1];
    end
    if (state_r == ST_NUM_Y_WAIT && mul_done[0]) begin
      y_r <= product[0] - product[1];
    end
    // Magnitudes and signs are registered ahead of the dividers. The sign
    // tests are written as reductions because a compare with zero maps to a
    // ripple chain of 58 bits.
    if (state_r == ST_CHECK) begin
      solvable_r   <= count_ok_r && !delta_r[P_W-1] && (|delta_r) && (delta_r <<< 4) >= ab_r;
      x_mag_r      <= x_r[P_W-1] ? NUM_W'(-x_r) : NUM_W'(x_r);
      y_mag_r      <= y_r[P_W-1] ? NUM_W'(-y_r) : NUM_W'(y_r);
      x_positive_r <= !x_r[P_W-1] && (|x_r);
      y_positive_r <= !y_r[P_W-1] && (|y_r);
    end
  end

  // ===========================================================================
  // Dividers
  // ===========================================================================
  logic             div_start;
  logic [      1:0] div_ready;
  logic [      1:0] div_valid;
  logic [QUO_W-1:0] quotient   [2];
  logic [      1:0] div_zero;
  logic [      1:0] div_seen_r;
  logic [QUO_W-1:0] quo_r      [2];

  assign div_start = state_r == ST_DIVIDE && solvable_r;

  for (genvar d = 0; d < 2; d++) begin : g_div
    tdbs_div_iter #(
        .NUM_W(NUM_W),
        .DEN_W(DELTA_W),
        .QUO_W(QUO_W),
        .FRAC (16)
    ) u_div (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_valid   (div_start),
        .o_ready   (div_ready[d]),
        .i_num     (d == 0 ? x_mag_r : y_mag_r),
        .i_den     (DELTA_W'(delta_r)),
        .o_valid   (div_valid[d]),
        .i_ready   (1'b1),
        .o_quo     (quotient[d]),
        .o_div_zero(div_zero[d])
    );

    always_ff @(posedge i_clk) begin
      if (div_valid[d]) begin
        quo_r[d] <= quotient[d];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      div_seen_r <= '0;
    end else if (div_start || i_flush) begin
      div_seen_r <= '0;
    end else begin
      div_seen_r <= div_seen_r | div_valid;
    end
  end

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  state_e state_nxt;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          state_nxt = ST_LOAD;
        end
      end
      ST_LOAD:   state_nxt = ST_DET;
      ST_DET:    state_nxt = ST_DET_WAIT;
      ST_DET_WAIT: begin
        if (mul_done[0]) begin
          state_nxt = ST_NUM_X;
        end
      end
      ST_NUM_X:  state_nxt = ST_NUM_X_WAIT;
      ST_NUM_X_WAIT: begin
        if (mul_done[0]) begin
          state_nxt = ST_NUM_Y;
        end
      end
      ST_NUM_Y:  state_nxt = ST_NUM_Y_WAIT;
      ST_NUM_Y_WAIT: begin
        if (mul_done[0]) begin
          state_nxt = ST_CHECK;
        end
      end
      ST_CHECK:  state_nxt = ST_DIVIDE;
      ST_DIVIDE: state_nxt = solvable_r ? ST_DIVIDE_WAIT : ST_DONE;
      ST_DIVIDE_WAIT: begin
        if (&div_seen_r) begin
          state_nxt = ST_DONE;
        end
      end
      default:   state_nxt = ST_IDLE;
    endcase
    if (i_flush) begin
      state_nxt = ST_IDLE;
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
  // Result
  // ===========================================================================
  // A quotient of all ones is the divider's overflow and also the first
  // magnitude the fit rejects.
  logic valid;

  assign valid = solvable_r && !(&quo_r[0]) && !(&quo_r[1]);

  assign o_done  = state_r == ST_DONE;
  assign o_valid = valid;
  assign o_vx    = x_positive_r ? -VEL_W'(quo_r[0]) : VEL_W'(quo_r[0]);
  assign o_vy    = y_positive_r ? -VEL_W'(quo_r[1]) : VEL_W'(quo_r[1]);
  assign o_idle  = state_r == ST_IDLE && (&div_ready) && !mul_busy[0] && !mul_busy[1];

  logic unused;
  assign unused = ^{div_zero, mul_busy[1], mul_done[1], ab_r[P_W-1]};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_multipliers_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_done[0] == mul_done[1]);

  a_delta_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_DIVIDE && solvable_r |-> delta_r < (P_W'(1) <<< DELTA_W));

  a_numerators_fit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_DIVIDE |-> x_r < (P_W'(1) <<< NUM_W) && x_r > -(P_W'(1) <<< NUM_W)
                   && y_r < (P_W'(1) <<< NUM_W) && y_r > -(P_W'(1) <<< NUM_W));
`endif

endmodule
