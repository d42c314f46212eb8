// =============================================================================
// tdbs_dbsm_asin_stage.sv : one double-rotation arcsine iteration
// =============================================================================

// The two rotations by atan(2^-ITER) are merged into three-input sums (four
// for the error term), each a carry-save level and one carry-propagate add.
// Subtracted terms enter inverted; their +1 corrections go into the free low
// bit of the shifted carry vectors and the adder carry-in. The direction
// comes from sign bits of the registered inputs only.
module tdbs_dbsm_asin_stage
  import tdbs_dbsm_pkg::*;
#(
    parameter int unsigned ITER   = 1,
    parameter int unsigned SIDE_W = 1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_valid,
    input  logic signed [ASIN_REG_W-1:0] i_x,
    input  logic signed [ASIN_REG_W-1:0] i_y,
    input  logic signed [ASIN_REG_W-1:0] i_t,
    input  logic signed [ASIN_REG_W-1:0] i_e,
    input  logic signed [       Z_W-1:0] i_z,
    input  logic        [    SIDE_W-1:0] i_side,
    output logic                         o_valid,
    output logic signed [ASIN_REG_W-1:0] o_x,
    output logic signed [ASIN_REG_W-1:0] o_y,
    output logic signed [ASIN_REG_W-1:0] o_t,
    output logic signed [ASIN_REG_W-1:0] o_e,
    output logic signed [       Z_W-1:0] o_z,
    output logic        [    SIDE_W-1:0] o_side
);

  localparam int W = ASIN_REG_W;
  localparam int SQUARE_SHIFT = 2 * ITER;
  localparam int HALF_SHIFT = ITER - 1;
  localparam real PI = 3.14159265358979323846;

  // 2 * round(2^24 atan(2^-ITER) / 2 pi)
  localparam int ATAN = int'(16777216.0 * $atan(2.0 ** (-real'(ITER))) / (2.0 * PI));
  localparam logic signed [Z_W-1:0] STEP = Z_W'(2 * ATAN);

  typedef logic [W-1:0] word_t;

  function automatic word_t shift_right(input logic signed [W-1:0] value, input int amount);
    if (amount >= W) begin
      return {W{value[W-1]}};
    end
    return word_t'(value >>> amount);
  endfunction

  // ===========================================================================
  // Carry-save sums
  // ===========================================================================
  logic up;
  word_t x_square;
  word_t y_square;
  word_t t_square;
  word_t x_half;
  word_t y_half;

  word_t x_sum;
  word_t x_carry;
  word_t y_sum;
  word_t y_carry;
  word_t e_sum1;
  word_t e_carry1;
  word_t e_sum2;
  word_t e_carry2;
  word_t y_term;
  word_t x_term;

  logic signed [W-1:0] x_nxt;
  logic signed [W-1:0] y_nxt;
  logic signed [W-1:0] t_nxt;
  logic signed [W-1:0] e_nxt;
  logic signed [Z_W-1:0] z_nxt;

  always_comb begin
    up = i_x[W-1] ? i_y[W-1] : i_e[W-1];

    x_square = shift_right(i_x, SQUARE_SHIFT);
    y_square = shift_right(i_y, SQUARE_SHIFT);
    t_square = shift_right(i_t, SQUARE_SHIFT);
    x_half = shift_right(i_x, HALF_SHIFT);
    y_half = shift_right(i_y, HALF_SHIFT);

    // x - x_square - d y_half
    y_term = up ? ~y_half : y_half;
    x_sum = i_x ^ ~x_square ^ y_term;
    x_carry = (i_x & ~x_square) | (i_x & y_term) | (~x_square & y_term);
    x_nxt = x_sum + {x_carry[W-2:0], 1'b1} + word_t'(up);

    // y - y_square + d x_half
    x_term = up ? x_half : ~x_half;
    y_sum = i_y ^ ~y_square ^ x_term;
    y_carry = (i_y & ~y_square) | (i_y & x_term) | (~y_square & x_term);
    y_nxt = y_sum + {y_carry[W-2:0], 1'b1} + word_t'(!up);

    // e + d x_half - y_square - t_square
    e_sum1 = i_e ^ x_term ^ ~y_square;
    e_carry1 = (i_e & x_term) | (i_e & ~y_square) | (x_term & ~y_square);
    e_sum2 = e_sum1 ^ {e_carry1[W-2:0], 1'b1} ^ ~t_square;
    e_carry2 = (e_sum1 & {e_carry1[W-2:0], 1'b1}) | (e_sum1 & ~t_square) |
        ({e_carry1[W-2:0], 1'b1} & ~t_square);
    e_nxt = e_sum2 + {e_carry2[W-2:0], 1'b1} + word_t'(!up);

    t_nxt = i_t + t_square;
    z_nxt = up ? i_z + STEP : i_z - STEP;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic                     valid_r;
  logic signed [     W-1:0] x_r;
  logic signed [     W-1:0] y_r;
  logic signed [     W-1:0] t_r;
  logic signed [     W-1:0] e_r;
  logic signed [   Z_W-1:0] z_r;
  logic        [SIDE_W-1:0] side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      x_r    <= x_nxt;
      y_r    <= y_nxt;
      t_r    <= t_nxt;
      e_r    <= e_nxt;
      z_r    <= z_nxt;
      side_r <= i_side;
    end
  end

  assign o_valid = valid_r;
  assign o_x     = x_r;
  assign o_y     = y_r;
  assign o_t     = t_r;
  assign o_e     = e_r;
  assign o_z     = z_r;
  assign o_side  = side_r;

  // carry bits shifted out of the word
  logic unused_carry;
  assign unused_carry = ^{x_carry[W-1], y_carry[W-1], e_carry1[W-1], e_carry2[W-1]};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (ITER < 1) begin : g_bad_iter
    $error("tdbs_dbsm_asin_stage: ITER starts at 1");
  end

  a_error_tracks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_e == o_y - o_t);
`endif

endmodule
