// =============================================================================
// tdbs_rfft_path.sv : range window multiply, SDF stages and rounding
// =============================================================================

module tdbs_rfft_path
  import tdbs_pkg::*;
#(
    parameter int unsigned DATA_W = 18,
    parameter int unsigned SAT_W  = 6
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_tick,
    input  logic                   i_clear,
    input  logic [    LOG2N_W-1:0] i_log2,
    input  logic [RFFT_STAGES-1:0] i_scale,
    input  logic                   i_valid,
    input  logic                   i_pad,
    input  logic [     CPLX_W-1:0] i_x,
    input  logic [   SAMPLE_W-1:0] i_window,
    output logic                   o_valid,
    output logic [     CPLX_W-1:0] o_sample,
    output logic [      SAT_W-1:0] o_sat
);

  localparam int unsigned NUM_STAGES = RFFT_STAGES;
  localparam int unsigned PROD_W = 2 * SAMPLE_W;

  localparam logic [1:0] ROT_NONE = 2'd0;
  localparam logic [1:0] ROT_MINUS_J = 2'd1;
  localparam logic [1:0] ROT_TWIDDLE = 2'd2;
  localparam logic [1:0] ROT_LONE = 2'd3;

  // ===========================================================================
  // Rounding
  // ===========================================================================
  function automatic logic signed [DATA_W-1:0] window_round(input logic signed [PROD_W-1:0] product,
                                                            output logic hit);
    logic signed [PROD_W-13:0] rounded;
    rounded = (PROD_W - 12)'((product + PROD_W'(1 << 12)) >>> 13);
    hit     = 1'b1;
    if (rounded > (PROD_W - 12)'(2 ** (DATA_W - 1) - 1)) return DATA_W'(2 ** (DATA_W - 1) - 1);
    if (rounded < -(PROD_W - 12)'(2 ** (DATA_W - 1))) return DATA_W'(-(2 ** (DATA_W - 1)));
    hit = 1'b0;
    return rounded[DATA_W-1:0];
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] out_round(input logic signed [DATA_W-1:0] value,
                                                           output logic hit);
    logic signed [DATA_W-2:0] rounded;
    rounded = (DATA_W - 1)'(((DATA_W + 1)'(value) + (DATA_W + 1)'(2)) >>> 2);
    hit     = 1'b1;
    if (rounded > (DATA_W - 1)'(2 ** (SAMPLE_W - 1) - 1)) return SAMPLE_W'(2 ** (SAMPLE_W - 1) - 1);
    if (rounded < -(DATA_W - 1)'(2 ** (SAMPLE_W - 1))) return SAMPLE_W'(-(2 ** (SAMPLE_W - 1)));
    hit = 1'b0;
    return rounded[SAMPLE_W-1:0];
  endfunction

  // ===========================================================================
  // Window multiply
  // ===========================================================================
  logic                       f1_valid_r;
  logic                       f1_pad_r;
  logic signed [SAMPLE_W-1:0] f1_re_r;
  logic signed [SAMPLE_W-1:0] f1_im_r;
  logic signed [SAMPLE_W-1:0] f1_w_r;
  logic                       f2_valid_r;
  logic                       f2_pad_r;
  logic signed [  PROD_W-1:0] f2_re_r;
  logic signed [  PROD_W-1:0] f2_im_r;
  logic                       f3_valid_r;
  logic signed [  DATA_W-1:0] f3_re_r;
  logic signed [  DATA_W-1:0] f3_im_r;
  logic        [   SAT_W-1:0] f3_sat_r;

  logic signed [  DATA_W-1:0] win_re;
  logic signed [  DATA_W-1:0] win_im;
  logic                       win_hit_re;
  logic                       win_hit_im;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      f1_valid_r <= 1'b0;
      f2_valid_r <= 1'b0;
      f3_valid_r <= 1'b0;
    end else if (i_tick) begin
      f1_valid_r <= i_valid;
      f2_valid_r <= f1_valid_r;
      f3_valid_r <= f2_valid_r;
    end
  end

  always_comb begin
    win_re = window_round(f2_re_r, win_hit_re);
    win_im = window_round(f2_im_r, win_hit_im);
  end

  always_ff @(posedge i_clk) begin
    if (i_tick) begin
      f1_pad_r <= i_pad;
      f1_re_r  <= i_x[SAMPLE_W-1:0];
      f1_im_r  <= i_x[CPLX_W-1:SAMPLE_W];
      f1_w_r   <= i_window;
      f2_pad_r <= f1_pad_r;
      f2_re_r  <= f1_re_r * f1_w_r;
      f2_im_r  <= f1_im_r * f1_w_r;
      if (f2_pad_r) begin
        f3_re_r  <= '0;
        f3_im_r  <= '0;
        f3_sat_r <= '0;
      end else begin
        f3_re_r  <= win_re;
        f3_im_r  <= win_im;
        f3_sat_r <= SAT_W'(win_hit_re) + SAT_W'(win_hit_im);
      end
    end
  end

  // ===========================================================================
  // SDF stages
  // ===========================================================================
  logic                     stage_valid [NUM_STAGES+1];
  logic signed [DATA_W-1:0] stage_re    [NUM_STAGES+1];
  logic signed [DATA_W-1:0] stage_im    [NUM_STAGES+1];
  logic        [ SAT_W-1:0] stage_sat   [NUM_STAGES+1];
  logic                     stage_clear;

  assign stage_valid[0] = f3_valid_r;
  assign stage_re[0]    = f3_re_r;
  assign stage_im[0]    = f3_im_r;
  assign stage_sat[0]   = f3_sat_r;
  assign stage_clear    = i_clear;

  for (genvar i = 0; i < NUM_STAGES; i++) begin : g_stage
    // Stage s of the transform runs in hardware stage i = s + 9 - n. Odd
    // hardware stages open a pair at every size, so only the first stage
    // switches between the lone rotation and the pair twiddle.
    logic       bypass;
    logic       scale;
    logic [1:0] rotate;
    int         s;

    always_comb begin
      s      = i - (NUM_STAGES - int'(i_log2));
      bypass = s < 0;
      scale  = bypass ? 1'b0 : i_scale[s[3:0]];
      if (bypass || i == NUM_STAGES - 1) begin
        rotate = ROT_NONE;
      end else if (i % 2 == 1) begin
        rotate = ROT_MINUS_J;
      end else if (s == 0) begin
        rotate = ROT_LONE;
      end else begin
        rotate = ROT_TWIDDLE;
      end
    end

    tdbs_rfft_stage #(
        .STAGE (i),
        .DATA_W(DATA_W),
        .SAT_W (SAT_W)
    ) u_stage (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_tick  (i_tick),
        .i_clear (stage_clear),
        .i_bypass(bypass),
        .i_scale (scale),
        .i_rotate(rotate),
        .i_valid (stage_valid[i]),
        .i_re    (stage_re[i]),
        .i_im    (stage_im[i]),
        .i_sat   (stage_sat[i]),
        .o_valid (stage_valid[i+1]),
        .o_re    (stage_re[i+1]),
        .o_im    (stage_im[i+1]),
        .o_sat   (stage_sat[i+1])
    );
  end

  // ===========================================================================
  // Output rounding
  // ===========================================================================
  logic signed [SAMPLE_W-1:0] fin_re;
  logic signed [SAMPLE_W-1:0] fin_im;
  logic                       fin_hit_re;
  logic                       fin_hit_im;

  always_comb begin
    fin_re = out_round(stage_re[NUM_STAGES], fin_hit_re);
    fin_im = out_round(stage_im[NUM_STAGES], fin_hit_im);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else if (i_tick) begin
      o_valid <= stage_valid[NUM_STAGES];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tick) begin
      o_sample <= {fin_im, fin_re};
      o_sat    <= SAT_W'(stage_sat[NUM_STAGES] + SAT_W'(fin_hit_re) + SAT_W'(fin_hit_im));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  localparam int unsigned HELD_MAX = 2 * (1 << NUM_STAGES);
  localparam int unsigned HELD_W = $clog2(HELD_MAX + 1);

  // samples taken on a tick and not yet delivered
  logic [HELD_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else if (i_tick) begin
      held_r <= held_r + HELD_W'(i_valid) - HELD_W'(o_valid);
    end
  end

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_tick |=> $stable(
      o_valid
  ) && $stable(
      o_sample
  ) && $stable(
      o_sat
  ));

  a_no_extra_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tick && o_valid |-> held_r != '0);

  a_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(held_r) <= HELD_MAX);

  // The SDF is cleared only for a new size, after every sample has left
  a_clear_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> held_r == '0);
`endif

endmodule
