// =============================================================================
// tdbs_dbf_front.sv : calibration, motion correction and beam rotations
// =============================================================================

module tdbs_dbf_front
  import tdbs_pkg::*;
  import tdbs_dbf_pkg::*;
#(
    parameter int SIDE_W = 8
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_clear,
    input  logic                                  i_valid,
    input  logic        [  LANES-1:0][CPLX_W-1:0] i_x,
    input  logic        [ CPLX_W-1:0]             i_cal,
    input  logic        [  DOP_W-1:0]             i_dop,
    input  logic        [   TX_W-1:0]             i_tx,
    input  logic        [LOG2N_W-1:0]             i_log2_nd,
    input  logic        [  NTX_W-1:0]             i_n_tx,
    input  logic        [ SIDE_W-1:0]             i_side,
    output logic                                  o_valid,
    output logic signed [  ROT_W-1:0]             o_u_re   [LANES][ROTS],
    output logic signed [  ROT_W-1:0]             o_u_im   [LANES][ROTS],
    output logic        [ SIDE_W-1:0]             o_side,
    output logic                                  o_busy
);

  localparam int STAGES = 7;
  localparam int QUARTER = 384;
  localparam int TURN = 4 * QUARTER;
  localparam int QUARTER_W = 9;
  localparam int TABLE_W = 16;
  localparam int FOLD_W = TABLE_W + 1;
  localparam int EXP_W = 12;
  localparam int STEP_LOG2 = 9;
  localparam int PROD_W = 2 * SAMPLE_W;
  localparam logic signed [PROD_W:0] SAT_HI = 32767;
  localparam logic signed [PROD_W:0] SAT_LO = -32768;
  localparam logic signed [PROD_W:0] ROUND_HALF = 16384;

  // Cosine of W32^m for m = 1 to 7, Q1.15
  localparam logic signed [15:0] ROT_C[1:ROTS-1] = '{
      16'sd32138,
      16'sd30274,
      16'sd27246,
      16'sd23170,
      16'sd18205,
      16'sd12540,
      16'sd6393
  };

  // ===========================================================================
  // Arithmetic helpers
  // ===========================================================================
  // Product with a positive constant, added up from its canonical signed
  // digits to avoid one adder row for every set bit
  function automatic logic signed [PROD_W-1:0] times_const(input logic signed [SAMPLE_W-1:0] value,
                                                           input int coef);
    logic signed [PROD_W-1:0] wide;
    logic signed [PROD_W-1:0] sum;
    int                       rest;
    wide = PROD_W'(value);
    sum  = '0;
    rest = coef;
    for (int bit_index = 0; bit_index <= SAMPLE_W; bit_index++) begin
      if (rest[1:0] == 2'b01) begin
        sum  = sum + (wide <<< bit_index);
        rest = rest - 1;
      end else if (rest[1:0] == 2'b11) begin
        sum  = sum - (wide <<< bit_index);
        rest = rest + 1;
      end
      rest = rest >>> 1;
    end
    return sum;
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] sat16_round(input logic signed [PROD_W:0] value,
                                                             input int shift);
    logic signed [PROD_W:0] half;
    logic signed [PROD_W:0] rounded;
    half    = (PROD_W + 1)'(1) << (shift - 1);
    rounded = (value + half) >>> shift;
    if (rounded > SAT_HI) begin
      return 16'sh7FFF;
    end else if (rounded < SAT_LO) begin
      return 16'sh8000;
    end
    return rounded[SAMPLE_W-1:0];
  endfunction

  function automatic logic signed [ROT_W-1:0] round15(input logic signed [PROD_W:0] value);
    return ROT_W'((value + ROUND_HALF) >>> 15);
  endfunction

  // ===========================================================================
  // Control pipeline
  // ===========================================================================
  logic [STAGES-1:0] valid_r;
  logic [SIDE_W-1:0] side_r  [STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    side_r[0] <= i_side;
    for (int stage = 1; stage < STAGES; stage++) begin
      side_r[stage] <= side_r[stage-1];
    end
  end

  // ===========================================================================
  // Motion twiddle
  // ===========================================================================
  logic        [    DOP_W-1:0] dop_a;
  logic        [     TX_W-1:0] tx_a;
  logic        [  LOG2N_W-1:0] log2_nd_a;
  logic        [    NTX_W-1:0] n_tx_a;
  logic signed [    EXP_W-1:0] dop_signed;
  logic signed [    EXP_W-1:0] dop_scaled;
  logic signed [    EXP_W-1:0] step;
  logic signed [    EXP_W-1:0] e_raw;
  logic        [      E_W-1:0] e_a;
  logic        [          1:0] quadrant_b;
  logic        [QUARTER_W-1:0] index_b;
  logic                        e_zero_b;
  logic        [QUARTER_W-1:0] far_index;
  logic        [  TABLE_W-1:0] near_value;
  logic        [  TABLE_W-1:0] far_value;
  logic signed [   FOLD_W-1:0] cos_full;
  logic signed [   FOLD_W-1:0] sin_neg_full;
  logic signed [ SAMPLE_W-1:0] motion_c_c;
  logic signed [ SAMPLE_W-1:0] motion_s_c;
  logic                        e_zero_c;
  logic                        e_zero_d;

  always_ff @(posedge i_clk) begin
    dop_a     <= i_dop;
    tx_a      <= i_tx;
    log2_nd_a <= i_log2_nd;
    n_tx_a    <= i_n_tx;
  end

  // e = (t * d_s * 1536 / (N_d * N_tx)) mod 1536, with |t * d_s * K| < 768
  always_comb begin
    dop_signed = EXP_W'(dop_a);
    if (dop_a[3'(log2_nd_a-LOG2N_W'(1))]) begin
      dop_signed = EXP_W'(dop_a) - (EXP_W'(1) <<< log2_nd_a);
    end
    dop_scaled = dop_signed <<< (LOG2N_W'(STEP_LOG2) - log2_nd_a);
    case (n_tx_a)
      2'd2:    step = (dop_scaled + (dop_scaled <<< 1)) >>> 1;
      2'd3:    step = dop_scaled;
      default: step = dop_scaled + (dop_scaled <<< 1);
    endcase
    case (tx_a)
      2'd0:    e_raw = '0;
      2'd1:    e_raw = step;
      default: e_raw = step <<< 1;
    endcase
    e_a = (e_raw < 0) ? E_W'(e_raw + EXP_W'(TURN)) : E_W'(e_raw);
  end

  always_ff @(posedge i_clk) begin
    e_zero_b <= e_a == '0;
    if (e_a >= E_W'(3 * QUARTER)) begin
      quadrant_b <= 2'd3;
      index_b    <= QUARTER_W'(e_a - E_W'(3 * QUARTER));
    end else if (e_a >= E_W'(2 * QUARTER)) begin
      quadrant_b <= 2'd2;
      index_b    <= QUARTER_W'(e_a - E_W'(2 * QUARTER));
    end else if (e_a >= E_W'(QUARTER)) begin
      quadrant_b <= 2'd1;
      index_b    <= QUARTER_W'(e_a - E_W'(QUARTER));
    end else begin
      quadrant_b <= 2'd0;
      index_b    <= QUARTER_W'(e_a);
    end
  end

  assign far_index = QUARTER_W'(QUARTER) - index_b;

  tdbs_dbf_quarter_rom u_near_rom (
      .i_index(index_b),
      .o_value(near_value)
  );

  tdbs_dbf_quarter_rom u_far_rom (
      .i_index(far_index),
      .o_value(far_value)
  );

  // fold the quadrant, then clamp +32768
  always_comb begin
    case (quadrant_b)
      2'd0: begin
        cos_full     = FOLD_W'(near_value);
        sin_neg_full = -FOLD_W'(far_value);
      end
      2'd1: begin
        cos_full     = -FOLD_W'(far_value);
        sin_neg_full = -FOLD_W'(near_value);
      end
      2'd2: begin
        cos_full     = -FOLD_W'(near_value);
        sin_neg_full = FOLD_W'(far_value);
      end
      default: begin
        cos_full     = FOLD_W'(far_value);
        sin_neg_full = FOLD_W'(near_value);
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    motion_c_c <= (cos_full > FOLD_W'(32767)) ? 16'sh7FFF : cos_full[15:0];
    motion_s_c <= (sin_neg_full > FOLD_W'(32767)) ? 16'sh7FFF : sin_neg_full[15:0];
    e_zero_c   <= e_zero_b;
    e_zero_d   <= e_zero_c;
  end

  // ===========================================================================
  // Lane datapaths
  // ===========================================================================
  logic [CPLX_W-1:0] cal_a;

  always_ff @(posedge i_clk) begin
    cal_a <= i_cal;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic signed [SAMPLE_W-1:0] x_re_a;
    logic signed [SAMPLE_W-1:0] x_im_a;
    logic signed [  PROD_W-1:0] cal_prod_b   [       4];
    logic signed [SAMPLE_W-1:0] y_re_c;
    logic signed [SAMPLE_W-1:0] y_im_c;
    logic signed [  PROD_W-1:0] motion_prod_d[       4];
    logic signed [SAMPLE_W-1:0] y_re_d;
    logic signed [SAMPLE_W-1:0] y_im_d;
    logic signed [SAMPLE_W-1:0] z_re_e;
    logic signed [SAMPLE_W-1:0] z_im_e;
    logic signed [  PROD_W-1:0] re_prod_f    [1:ROTS-1];
    logic signed [  PROD_W-1:0] im_prod_f    [1:ROTS-1];
    logic signed [SAMPLE_W-1:0] z_re_f;
    logic signed [SAMPLE_W-1:0] z_im_f;
    logic signed [   ROT_W-1:0] u_re_g       [    ROTS];
    logic signed [   ROT_W-1:0] u_im_g       [    ROTS];
    logic signed [SAMPLE_W-1:0] cal_re;
    logic signed [SAMPLE_W-1:0] cal_im;

    assign cal_re = cal_a[SAMPLE_W-1:0];
    assign cal_im = cal_a[CPLX_W-1:SAMPLE_W];

    // input
    always_ff @(posedge i_clk) begin
      x_re_a <= i_x[lane][SAMPLE_W-1:0];
      x_im_a <= i_x[lane][CPLX_W-1:SAMPLE_W];
    end

    // calibration products
    always_ff @(posedge i_clk) begin
      cal_prod_b[0] <= x_re_a * cal_re;
      cal_prod_b[1] <= x_im_a * cal_im;
      cal_prod_b[2] <= x_re_a * cal_im;
      cal_prod_b[3] <= x_im_a * cal_re;
    end

    // calibrated sample, Q2.14 product
    always_ff @(posedge i_clk) begin
      y_re_c <= sat16_round((PROD_W + 1)'(cal_prod_b[0]) - (PROD_W + 1)'(cal_prod_b[1]), 14);
      y_im_c <= sat16_round((PROD_W + 1)'(cal_prod_b[2]) + (PROD_W + 1)'(cal_prod_b[3]), 14);
    end

    // motion products
    always_ff @(posedge i_clk) begin
      motion_prod_d[0] <= y_re_c * motion_c_c;
      motion_prod_d[1] <= y_im_c * motion_s_c;
      motion_prod_d[2] <= y_re_c * motion_s_c;
      motion_prod_d[3] <= y_im_c * motion_c_c;
      y_re_d           <= y_re_c;
      y_im_d           <= y_im_c;
    end

    // corrected sample
    always_ff @(posedge i_clk) begin
      if (e_zero_d) begin
        z_re_e <= y_re_d;
        z_im_e <= y_im_d;
      end else begin
        z_re_e <= sat16_round(
            (PROD_W + 1)'(motion_prod_d[0]) - (PROD_W + 1)'(motion_prod_d[1]), 15
        );
        z_im_e <= sat16_round(
            (PROD_W + 1)'(motion_prod_d[2]) + (PROD_W + 1)'(motion_prod_d[3]), 15
        );
      end
    end

    // rotation products
    always_ff @(posedge i_clk) begin
      for (int m = 1; m < ROTS; m++) begin
        re_prod_f[m] <= times_const(z_re_e, int'(ROT_C[m]));
        im_prod_f[m] <= times_const(z_im_e, int'(ROT_C[m]));
      end
      z_re_f <= z_re_e;
      z_im_f <= z_im_e;
    end

    // Rotated copies, index 0 is the sample itself. The sine of W32^m is
    // minus the cosine of W32^(8-m), so the cosine products serve both.
    always_ff @(posedge i_clk) begin
      u_re_g[0] <= ROT_W'(z_re_f);
      u_im_g[0] <= ROT_W'(z_im_f);
      for (int m = 1; m < ROTS; m++) begin
        u_re_g[m] <= round15((PROD_W + 1)'(re_prod_f[m]) + (PROD_W + 1)'(im_prod_f[ROTS-m]));
        u_im_g[m] <= round15((PROD_W + 1)'(im_prod_f[m]) - (PROD_W + 1)'(re_prod_f[ROTS-m]));
      end
    end

    assign o_u_re[lane] = u_re_g;
    assign o_u_im[lane] = u_im_g;
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_side  = side_r[STAGES-1];
  assign o_busy  = |valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_e_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[0] |-> e_a < E_W'(TURN));

  a_busy_covers_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_busy);
`endif

endmodule
