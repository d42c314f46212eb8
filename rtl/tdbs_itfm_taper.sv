// =============================================================================
// tdbs_itfm_taper.sv : burst zeroing, taper and clipping weight on read
// =============================================================================

module tdbs_itfm_taper
  import tdbs_pkg::*;
#(
    parameter int unsigned DILATE_W = 2
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  ctx_t [NUM_CTX-1:0]               i_ctx,
    input  logic [NUM_CTX-1:0][DILATE_W-1:0] i_dilate,
    input  logic                             i_valid,
    input  smp_t                             i_smp,
    input  logic                             i_flag,
    input  logic                             i_zero,
    input  logic                             i_weigh,
    input  logic                             i_whole,
    output logic                             o_valid,
    output smp_t                             o_smp
);

  localparam int unsigned TAPER_LEN = 8;
  localparam int unsigned REACH = (1 << DILATE_W) - 1 + TAPER_LEN;
  localparam int unsigned SPAN = 2 * REACH + 1;
  localparam int unsigned DIST_W = $clog2(REACH + 2);
  localparam int unsigned CODE_W = DIST_W + 1;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned TAPER_PROD_W = SAMPLE_W + COEF_W + 1;
  localparam int unsigned WEIGHT_PROD_W = SAMPLE_W + WEIGHT_W + 1;
  localparam int unsigned STAT_W = 16;
  localparam logic [DIST_W-1:0] FAR = DIST_W'(REACH + 1);
  localparam logic [STAT_W-1:0] STAT_MAX = '1;

  typedef struct packed {
    smp_t smp;
    logic zero;
    logic weigh;
    logic whole;
  } entry_t;

  typedef struct packed {
    smp_t smp;
    logic zero;
    logic weigh;
  } lane_t;

  typedef enum logic [1:0] {
    MODE_PASS  = 2'd0,
    MODE_ZERO  = 2'd1,
    MODE_TAPER = 2'd2
  } mode_e;

  // Nested on the two low bits, so Yosys keeps the table as logic
  function automatic logic [COEF_W-1:0] taper_coef(input logic [CODE_W-1:0] code);
    logic [COEF_W-1:0] coef;
    coef = '0;
    case (code[CODE_W-1:2])
      (CODE_W - 2)'(0):
      case (code[1:0])
        2'd1: coef = 16'd988;
        2'd2: coef = 16'd3833;
        2'd3: coef = 16'd8192;
        default: coef = '0;
      endcase
      (CODE_W - 2)'(1):
      case (code[1:0])
        2'd0: coef = 16'd13539;
        2'd1: coef = 16'd19229;
        2'd2: coef = 16'd24576;
        2'd3: coef = 16'd28935;
      endcase
      (CODE_W - 2)'(2):
      case (code[1:0])
        2'd0: coef = 16'd31780;
        default: coef = '0;
      endcase
      default: coef = '0;
    endcase
    return coef;
  endfunction

  // ===========================================================================
  // Flag window
  // ===========================================================================
  // Position 0 holds the newest sample and REACH the one leaving. The window
  // moves with every input, and with no input once the newest entry closes
  // its RX, so every flag within REACH of the leaving sample is present.
  logic   [SPAN-1:0] win_valid_r;
  logic   [SPAN-1:0] win_flag_r;
  logic   [SPAN-1:0] win_start_r;
  entry_t            win_entry_r [REACH+1];
  logic              tail_open_r;
  logic              shift;
  logic              in_start;
  entry_t            in_entry;

  always_comb begin
    in_start       = i_smp.kind != TOK_DATA || i_smp.index == '0;
    in_entry.smp   = i_smp;
    in_entry.zero  = i_zero;
    in_entry.weigh = i_weigh;
    in_entry.whole = i_whole;
    shift          = i_valid || !tail_open_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_valid_r <= '0;
      win_flag_r  <= '0;
      win_start_r <= '0;
      tail_open_r <= 1'b0;
    end else if (shift) begin
      win_valid_r <= {win_valid_r[SPAN-2:0], i_valid};
      win_flag_r  <= {win_flag_r[SPAN-2:0], i_valid && i_flag && i_smp.kind == TOK_DATA};
      win_start_r <= {win_start_r[SPAN-2:0], i_valid && in_start};
      tail_open_r <= i_valid && i_smp.kind == TOK_DATA && !i_smp.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (shift) begin
      win_entry_r[0] <= in_entry;
      for (int i = 1; i <= REACH; i++) begin
        win_entry_r[i] <= win_entry_r[i-1];
      end
    end
  end

  // ===========================================================================
  // Distance to the nearest flag of the same RX
  // ===========================================================================
  logic [DIST_W-1:0] dist_ahead;
  logic [DIST_W-1:0] dist_behind;
  logic [DIST_W-1:0] nearest;
  logic              same_ahead;
  logic              same_behind;

  always_comb begin
    dist_ahead = FAR;
    same_ahead = 1'b1;
    for (int j = 1; j <= REACH; j++) begin
      same_ahead = same_ahead && !win_start_r[REACH-j];
      if (same_ahead && win_flag_r[REACH-j] && dist_ahead == FAR) begin
        dist_ahead = DIST_W'(j);
      end
    end

    dist_behind = FAR;
    same_behind = !win_start_r[REACH];
    for (int j = 1; j <= REACH; j++) begin
      if (same_behind && win_flag_r[REACH+j] && dist_behind == FAR) begin
        dist_behind = DIST_W'(j);
      end
      same_behind = same_behind && !win_start_r[REACH+j];
    end

    if (win_flag_r[REACH]) begin
      nearest = '0;
    end else if (dist_ahead < dist_behind) begin
      nearest = dist_ahead;
    end else begin
      nearest = dist_behind;
    end
  end

  // ===========================================================================
  // Stage 1: leaving sample and its distance
  // ===========================================================================
  logic                  q1_valid_r;
  entry_t                q1_entry_r;
  logic   [  DIST_W-1:0] q1_dist_r;
  logic   [DILATE_W-1:0] q1_dilate_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q1_valid_r <= 1'b0;
    end else begin
      q1_valid_r <= shift && win_valid_r[REACH];
    end
  end

  always_ff @(posedge i_clk) begin
    q1_entry_r  <= win_entry_r[REACH];
    q1_dist_r   <= nearest;
    q1_dilate_r <= i_dilate[win_entry_r[REACH].smp.tag];
  end

  // ===========================================================================
  // Stage 2: sample weight and burst count
  // ===========================================================================
  logic signed [CODE_W-1:0] code;
  mode_e                    mode;
  logic                     sample;
  logic                     burst_start;
  logic                     prev_zero_r;
  logic        [STAT_W-1:0] stat_count_r;
  logic        [STAT_W-1:0] stat_count_nxt;
  logic                     frame_end;

  logic                     q2_valid_r;
  lane_t                    q2_entry_r;
  mode_e                    q2_mode_r;
  logic        [COEF_W-1:0] q2_coef_r;

  always_comb begin
    code   = CODE_W'(q1_dist_r) - CODE_W'(q1_dilate_r);
    sample = q1_entry_r.smp.kind == TOK_DATA;
    if (q1_entry_r.whole || code <= 0) begin
      mode = MODE_ZERO;
    end else if (code <= $signed(CODE_W'(TAPER_LEN))) begin
      mode = MODE_TAPER;
    end else begin
      mode = MODE_PASS;
    end

    // a zeroed chirp reads as zeros and is not counted
    burst_start = q1_valid_r && sample && !q1_entry_r.zero && mode == MODE_ZERO &&
        (q1_entry_r.smp.index == '0 || (!prev_zero_r && !q1_entry_r.whole));

    stat_count_nxt = stat_count_r;
    if (burst_start && stat_count_r != STAT_MAX) begin
      stat_count_nxt = stat_count_r + 1'b1;
    end
    frame_end = q1_valid_r && q1_entry_r.smp.kind == TOK_FRAME_END;
    if (frame_end) begin
      stat_count_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q2_valid_r   <= 1'b0;
      prev_zero_r  <= 1'b0;
      stat_count_r <= '0;
    end else begin
      q2_valid_r   <= q1_valid_r;
      stat_count_r <= stat_count_nxt;
      if (q1_valid_r && sample) begin
        prev_zero_r <= mode == MODE_ZERO;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    q2_entry_r.smp <= q1_entry_r.smp;
    q2_entry_r.zero <= q1_entry_r.zero;
    q2_entry_r.weigh <= q1_entry_r.weigh;
    q2_mode_r <= mode;
    q2_coef_r <= taper_coef(code);

    // the frame's burst count rides on its FRAME_END token
    if (frame_end) begin
      q2_entry_r.smp.sample <= CPLX_W'(stat_count_r);
      q2_entry_r.zero       <= 1'b0;
      q2_entry_r.weigh      <= 1'b0;
      q2_mode_r             <= MODE_PASS;
    end
  end

  // ===========================================================================
  // Stage 3: taper multiply
  // ===========================================================================
  logic                           q3_valid_r;
  lane_t                          q3_entry_r;
  mode_e                          q3_mode_r;
  logic signed [TAPER_PROD_W-1:0] q3_prod_re_r;
  logic signed [TAPER_PROD_W-1:0] q3_prod_im_r;
  logic signed [    SAMPLE_W-1:0] q2_re;
  logic signed [    SAMPLE_W-1:0] q2_im;
  logic signed [        COEF_W:0] q2_coef;

  always_comb begin
    q2_re   = q2_entry_r.smp.sample[SAMPLE_W-1:0];
    q2_im   = q2_entry_r.smp.sample[CPLX_W-1:SAMPLE_W];
    q2_coef = {1'b0, q2_coef_r};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q3_valid_r <= 1'b0;
    end else begin
      q3_valid_r <= q2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    q3_entry_r   <= q2_entry_r;
    q3_mode_r    <= q2_mode_r;
    q3_prod_re_r <= q2_re * q2_coef;
    q3_prod_im_r <= q2_im * q2_coef;
  end

  // ===========================================================================
  // Stage 4: tapered sample and clipping weight
  // ===========================================================================
  // Every coefficient is below 1.0, so the rounded product fits 16 bits.
  function automatic logic [SAMPLE_W-1:0] taper_round(
      input logic signed [TAPER_PROD_W-1:0] product);
    return SAMPLE_W'((product + TAPER_PROD_W'(1 << 14)) >>> 15);
  endfunction

  logic                       q4_valid_r;
  lane_t                      q4_entry_r;
  logic signed [SAMPLE_W-1:0] q4_re_r;
  logic signed [SAMPLE_W-1:0] q4_im_r;
  logic signed [  WEIGHT_W:0] q4_weight_r;
  logic        [SAMPLE_W-1:0] q3_re;
  logic        [SAMPLE_W-1:0] q3_im;

  always_comb begin
    case (q3_mode_r)
      MODE_ZERO: begin
        q3_re = '0;
        q3_im = '0;
      end
      MODE_TAPER: begin
        q3_re = taper_round(q3_prod_re_r);
        q3_im = taper_round(q3_prod_im_r);
      end
      default: begin
        q3_re = q3_entry_r.smp.sample[SAMPLE_W-1:0];
        q3_im = q3_entry_r.smp.sample[CPLX_W-1:SAMPLE_W];
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q4_valid_r <= 1'b0;
    end else begin
      q4_valid_r <= q3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    q4_entry_r  <= q3_entry_r;
    q4_re_r     <= q3_re;
    q4_im_r     <= q3_im;
    q4_weight_r <= {1'b0, i_ctx[q3_entry_r.smp.tag].cfg.sat_weight};
  end

  // ===========================================================================
  // Stage 5: clipping weight multiply
  // ===========================================================================
  logic                            q5_valid_r;
  lane_t                           q5_entry_r;
  logic signed [     SAMPLE_W-1:0] q5_re_r;
  logic signed [     SAMPLE_W-1:0] q5_im_r;
  logic signed [WEIGHT_PROD_W-1:0] q5_prod_re_r;
  logic signed [WEIGHT_PROD_W-1:0] q5_prod_im_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q5_valid_r <= 1'b0;
    end else begin
      q5_valid_r <= q4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    q5_entry_r   <= q4_entry_r;
    q5_re_r      <= q4_re_r;
    q5_im_r      <= q4_im_r;
    q5_prod_re_r <= q4_re_r * q4_weight_r;
    q5_prod_im_r <= q4_im_r * q4_weight_r;
  end

  function automatic logic [SAMPLE_W-1:0] weigh(input logic signed [WEIGHT_PROD_W-1:0] product);
    logic signed [WEIGHT_PROD_W-15:0] rounded;
    rounded = (WEIGHT_PROD_W - 14)'((product + WEIGHT_PROD_W'(1 << 14)) >>> 15);
    if (rounded > (WEIGHT_PROD_W - 14)'(2 ** (SAMPLE_W - 1) - 1))
      return SAMPLE_W'(2 ** (SAMPLE_W - 1) - 1);
    if (rounded < -(WEIGHT_PROD_W - 14)'(2 ** (SAMPLE_W - 1)))
      return SAMPLE_W'(-(2 ** (SAMPLE_W - 1)));
    return rounded[SAMPLE_W-1:0];
  endfunction

  always_comb begin
    o_valid = q5_valid_r;
    o_smp   = q5_entry_r.smp;
    if (q5_entry_r.zero) begin
      o_smp.sample = '0;
    end else if (q5_entry_r.weigh) begin
      o_smp.sample = {weigh(q5_prod_im_r), weigh(q5_prod_re_r)};
    end else begin
      o_smp.sample = {q5_im_r, q5_re_r};
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // an RX enters the window without gaps, which the distance search relies on
  a_rx_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && i_smp.kind == TOK_DATA && i_smp.index != '0 |->
                   win_valid_r[0] && win_entry_r[0].smp.kind == TOK_DATA &&
                   win_entry_r[0].smp.rx == i_smp.rx &&
                   win_entry_r[0].smp.index == i_smp.index - 1'b1);

  a_bubble_between_rx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   shift && !i_valid && win_valid_r[0] |->
                   win_entry_r[0].smp.kind != TOK_DATA || win_entry_r[0].smp.last);

  a_start_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && i_smp.kind == TOK_DATA && i_smp.index == '0 |-> !tail_open_r);

  a_count_on_frame_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && o_smp.kind != TOK_FRAME_END |-> o_smp.kind == TOK_DATA ||
                   o_smp.sample == '0);
`endif

endmodule
