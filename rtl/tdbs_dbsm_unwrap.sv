// =============================================================================
// tdbs_dbsm_unwrap.sv : alias choice, coarse angle and normalized velocity
// =============================================================================

module tdbs_dbsm_unwrap
  import tdbs_pkg::*;
  import tdbs_dbsm_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  frame_const_t            i_const,
    input  logic                    i_valid,
    input  map_cell_t               i_cell,
    output logic                    o_valid,
    output logic signed  [XC_W-1:0] o_xc,
    output asin_side_t              o_side
);

  localparam int STAGES = 14;
  localparam int DS_W = DOP_W + 2;
  localparam int P0_W = DS_W + VEL_W + 1;
  localparam int PROD_W = V10_W + COS_W + 1;
  localparam int DIFF_W = PRED_W + 1;
  localparam int HALF_RECIP_W = RECIP_W / 2;
  localparam int XPART_W = VR_W + HALF_RECIP_W + 1;
  localparam int XPROD_W = VR_W + RECIP_W + 1;
  localparam int XRND_W = XPROD_W - 17;
  localparam int SLOPE_W = 17;
  localparam int WIDEN_W = SLOPE_W + BAND_ANGLE_W;
  localparam int BAND_W = WIDEN_W - 7;

  localparam logic signed [X_W-1:0] X_MAX = X_W'((1 << (X_W - 1)) - 1);
  localparam logic signed [X_W-1:0] X_MIN = X_W'(-(1 << (X_W - 1)));
  localparam logic signed [X_W-1:0] XC_ONE = X_W'(1 << 22);

  // rnd_18(-P) > X_MAX exactly when P <= 2^17 - 2^42, and < X_MIN when P > 2^17 + 2^42
  localparam longint X_HIGH_PROD = (longint'(1) << 17) - (longint'(1) << (X_W + 17));
  localparam longint X_LOW_PROD = (longint'(1) << 17) + (longint'(1) << (X_W + 17));

  logic        [       STAGES:1] valid_r;

  // ===========================================================================
  // Stage 1: signed Doppler bin, wrapped sine, stored alias
  // ===========================================================================
  map_cell_t                     cell_1;
  logic signed [       DS_W-1:0] ds_1;
  logic signed [      SIG_W-1:0] sine0_1;
  logic        [TRIG_ADDR_W-1:0] abs0_1;
  logic signed [            1:0] ks_1;

  logic        [        DOP_W:0] n_d;
  logic        [        DOP_W:0] half_nd;

  always_comb begin
    n_d     = (DOP_W + 1)'(1) << i_const.log2_nd;
    half_nd = n_d >> 1;
  end

  always_ff @(posedge i_clk) begin
    logic signed [SIG_W-1:0] sine_wrap;
    sine_wrap = i_cell.word.sine[SIG_W-1:0];
    cell_1 <= i_cell;
    ds_1 <= ({1'b0, i_cell.dop} >= half_nd) ? DS_W'($signed(
        {2'b0, i_cell.dop}
    ) - $signed(
        {1'b0, n_d}
    )) : DS_W'($signed(
        {2'b0, i_cell.dop}
    ));
    sine0_1 <= sine_wrap;
    abs0_1 <= sine_wrap[SIG_W-1] ? TRIG_ADDR_W'(-sine_wrap) : TRIG_ADDR_W'(sine_wrap);
    case (i_cell.word.alias_idx)
      2'b01:   ks_1 <= 2'sd1;
      2'b11:   ks_1 <= -2'sd1;
      default: ks_1 <= 2'sd0;
    endcase
  end

  // ===========================================================================
  // Stage 2: base velocity product, cosine of the stored sine
  // ===========================================================================
  map_cell_t                cell_2;
  logic signed [  P0_W-1:0] p0_2;
  logic signed [ SIG_W-1:0] sine0_2;
  logic signed [       1:0] ks_2;
  logic        [ASIN_W-1:0] asin0_2;
  logic        [ COS_W-1:0] cos0_2;

  tdbs_dbsm_trig_rom u_rom_stored (
      .i_clk (i_clk),
      .i_en  (valid_r[1]),
      .i_addr(abs0_1),
      .o_asin(asin0_2),
      .o_cos (cos0_2)
  );

  logic signed [VEL_W:0] span;

  assign span = $signed({1'b0, i_const.vel_span});

  always_ff @(posedge i_clk) begin
    cell_2  <= cell_1;
    p0_2    <= ds_1 * span;
    sine0_2 <= sine0_1;
    ks_2    <= ks_1;
  end

  // ===========================================================================
  // Stage 3: v_0, prediction products
  // ===========================================================================
  map_cell_t                cell_3;
  logic signed [ VEL_W-1:0] v0_3;
  logic signed [PROD_W-1:0] prodx0_3;
  logic signed [PROD_W-1:0] prody0_3;
  logic signed [       1:0] ks_3;

  logic signed [  P0_W-1:0] p0_rounded;
  logic signed [   COS_W:0] cos0;
  logic signed [ SIG_W+4:0] sine0_scaled;

  always_comb begin
    cos0 = $signed({1'b0, cos0_2});
    sine0_scaled = $signed({sine0_2, 5'b0});
    p0_rounded = (p0_2 + (P0_W'(1) <<< (i_const.log2_nd - 1'b1))) >>> i_const.log2_nd;
  end

  always_ff @(posedge i_clk) begin
    cell_3   <= cell_2;
    v0_3     <= VEL_W'(p0_rounded);
    prodx0_3 <= i_const.vx10 * cos0;
    prody0_3 <= i_const.vy10 * sine0_scaled;
    ks_3     <= ks_2;
  end

  // ===========================================================================
  // Stage 4: v_p0 and the three candidates
  // ===========================================================================
  map_cell_t                cell_4;
  logic signed [PRED_W-1:0] vp0_4;
  logic signed [  VR_W-1:0] vk_4      [3];
  logic signed [       1:0] ks_4;

  logic signed [PROD_W+1:0] pred0_sum;

  // -((a + b + 256) >>> 9) is taken as (255 - a - b) >>> 9, which leaves one
  // carry chain in the stage instead of an add followed by a negation.
  always_comb begin
    pred0_sum = (PROD_W + 2)'(255) - (PROD_W + 2)'(prodx0_3) - (PROD_W + 2)'(prody0_3);
  end

  // index 0: k = -1, 1: k = 0, 2: k = +1
  always_ff @(posedge i_clk) begin
    cell_4  <= cell_3;
    vp0_4   <= PRED_W'(pred0_sum >>> 9);
    vk_4[0] <= VR_W'(v0_3) - VR_W'(span);
    vk_4[1] <= VR_W'(v0_3);
    vk_4[2] <= VR_W'(v0_3) + VR_W'(span);
    ks_4    <= ks_3;
  end

  // ===========================================================================
  // Stage 5: candidate errors
  // ===========================================================================
  map_cell_t                cell_5;
  logic signed [DIFF_W-1:0] diff_5 [3];
  logic signed [  VR_W-1:0] vk_5   [3];
  logic signed [       1:0] ks_5;

  always_ff @(posedge i_clk) begin
    cell_5 <= cell_4;
    for (int k = 0; k < 3; k++) begin
      diff_5[k] <= DIFF_W'(vk_4[k]) - DIFF_W'(vp0_4);
      vk_5[k]   <= vk_4[k];
    end
    ks_5 <= ks_4;
  end

  // ===========================================================================
  // Stage 6: magnitudes
  // ===========================================================================
  map_cell_t                cell_6;
  logic        [DIFF_W-1:0] err_6  [3];
  logic signed [  VR_W-1:0] vk_6   [3];
  logic signed [       1:0] ks_6;

  always_ff @(posedge i_clk) begin
    cell_6 <= cell_5;
    for (int k = 0; k < 3; k++) begin
      err_6[k] <= diff_5[k][DIFF_W-1] ? DIFF_W'(-diff_5[k]) : DIFF_W'(diff_5[k]);
      vk_6[k]  <= vk_5[k];
    end
    ks_6 <= ks_5;
  end

  // ===========================================================================
  // Stage 7: alias choice
  // ===========================================================================
  map_cell_t              cell_7;
  logic signed [     1:0] k_7;
  logic signed [     1:0] h_7;
  logic signed [VR_W-1:0] vr_7;

  logic        [     2:0] allowed;
  logic signed [     1:0] k_pick;
  logic signed [     2:0] k_delta;
  logic signed [     1:0] h_pick;
  logic                   zero_beats_plus;
  logic                   zero_beats_minus;
  logic                   plus_beats_minus;

  always_comb begin
    allowed = 3'b111;
    if (cell_6.word.alias_conf && i_const.n_tx == 2'd3) begin
      allowed = {ks_6 == 2'sd1, ks_6 == 2'sd0, ks_6 == -2'sd1};
    end else if (cell_6.word.alias_conf && i_const.n_tx == 2'd2) begin
      allowed = (ks_6 == 2'sd0) ? 3'b010 : 3'b101;
    end

    zero_beats_plus  = err_6[1] <= err_6[2];
    zero_beats_minus = err_6[1] <= err_6[0];
    plus_beats_minus = err_6[2] <= err_6[0];

    if (!i_const.good) begin
      k_pick = ks_6;
    end else if (allowed[1] && (!allowed[2] || zero_beats_plus) &&
                 (!allowed[0] || zero_beats_minus)) begin
      k_pick = 2'sd0;
    end else if (allowed[2] && (!allowed[0] || plus_beats_minus)) begin
      k_pick = 2'sd1;
    end else begin
      k_pick = -2'sd1;
    end

    // hypothesis shift, k - k_s taken modulo N_tx
    k_delta = 3'(k_pick) - 3'(ks_6);
    h_pick  = 2'sd0;
    if (i_const.n_tx == 2'd3) begin
      case (k_delta)
        -3'sd2, 3'sd1: h_pick = 2'sd1;
        -3'sd1, 3'sd2: h_pick = -2'sd1;
        default:       h_pick = 2'sd0;
      endcase
    end else if (i_const.n_tx == 2'd2) begin
      h_pick = k_delta[0] ? 2'sd1 : 2'sd0;
    end
  end

  always_ff @(posedge i_clk) begin
    cell_7 <= cell_6;
    k_7    <= k_pick;
    h_7    <= h_pick;
    case (k_pick)
      -2'sd1:  vr_7 <= vk_6[0];
      2'sd1:   vr_7 <= vk_6[2];
      default: vr_7 <= vk_6[1];
    endcase
  end

  // ===========================================================================
  // Stage 8: shifted coarse sine
  // ===========================================================================
  map_cell_t                     cell_8;
  logic signed [            1:0] k_8;
  logic signed [       VR_W-1:0] vr_8;
  logic signed [      SIG_W-1:0] sine_8;
  logic        [TRIG_ADDR_W-1:0] abs_8;

  logic signed [       SINE_W:0] shifted;
  logic signed [       SINE_W:0] offset;
  logic signed [      SIG_W-1:0] sine_wrapped;

  always_comb begin
    offset = (i_const.n_tx == 2'd3) ? (SINE_W + 1)'(OFF_TX3) : (SINE_W + 1)'(OFF_TX2);
    case (h_7)
      2'sd1:   shifted = (SINE_W + 1)'(cell_7.word.sine) - offset;
      -2'sd1:  shifted = (SINE_W + 1)'(cell_7.word.sine) + offset;
      default: shifted = (SINE_W + 1)'(cell_7.word.sine);
    endcase
    sine_wrapped = shifted[SIG_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    cell_8 <= cell_7;
    k_8    <= k_7;
    vr_8   <= vr_7;
    sine_8 <= sine_wrapped;
    abs_8  <= sine_wrapped[SIG_W-1] ? TRIG_ADDR_W'(-sine_wrapped) : TRIG_ADDR_W'(sine_wrapped);
  end

  // ===========================================================================
  // Stage 9: coarse angle lookup, x partial products
  // ===========================================================================
  map_cell_t                 cell_9;
  logic signed [        1:0] k_9;
  logic signed [   VR_W-1:0] vr_9;
  logic signed [  SIG_W-1:0] sine_9;
  logic        [ ASIN_W-1:0] asin_9;
  logic        [  COS_W-1:0] cos_9;
  logic signed [XPART_W-1:0] xhigh_9;
  logic signed [XPART_W-1:0] xlow_9;

  tdbs_dbsm_trig_rom u_rom_shifted (
      .i_clk (i_clk),
      .i_en  (valid_r[8]),
      .i_addr(abs_8),
      .o_asin(asin_9),
      .o_cos (cos_9)
  );

  logic signed [HALF_RECIP_W:0] recip_high;
  logic signed [HALF_RECIP_W:0] recip_low;

  assign recip_high = $signed({1'b0, i_const.recip[RECIP_W-1:HALF_RECIP_W]});
  assign recip_low  = $signed({1'b0, i_const.recip[HALF_RECIP_W-1:0]});

  always_ff @(posedge i_clk) begin
    cell_9  <= cell_8;
    k_9     <= k_8;
    vr_9    <= vr_8;
    sine_9  <= sine_8;
    xhigh_9 <= vr_8 * recip_high;
    xlow_9  <= vr_8 * recip_low;
  end

  // ===========================================================================
  // Stage 10: prediction products, full x product, coarse angle
  // ===========================================================================
  map_cell_t                 cell_10;
  logic signed [        1:0] k_10;
  logic signed [   VR_W-1:0] vr_10;
  logic signed [  SIG_W-1:0] sine_10;
  logic signed [  ANG_W-1:0] coarse_10;
  logic signed [ PROD_W-1:0] prodx_10;
  logic signed [ PROD_W-1:0] prody_10;
  logic signed [ PROD_W-1:0] crossx_10;
  logic signed [ PROD_W-1:0] crossy_10;
  logic signed [XPROD_W-1:0] xprod_10;

  logic signed [    COS_W:0] cos1;
  logic signed [  SIG_W+4:0] sine1_scaled;

  assign cos1 = $signed({1'b0, cos_9});
  assign sine1_scaled = $signed({sine_9, 5'b0});

  always_ff @(posedge i_clk) begin
    cell_10   <= cell_9;
    k_10      <= k_9;
    vr_10     <= vr_9;
    sine_10   <= sine_9;
    coarse_10 <= sine_9[SIG_W-1] ? -ANG_W'(asin_9) : ANG_W'(asin_9);
    prodx_10  <= i_const.vx10 * cos1;
    prody_10  <= i_const.vy10 * sine1_scaled;
    crossx_10 <= i_const.vx10 * sine1_scaled;
    crossy_10 <= i_const.vy10 * cos1;
    xprod_10  <= (XPROD_W'(xhigh_9) <<< HALF_RECIP_W) + XPROD_W'(xlow_9);
  end

  // ===========================================================================
  // Stage 11: v_pred, x and the band slope
  // ===========================================================================
  map_cell_t                 cell_11;
  logic signed [        1:0] k_11;
  logic signed [   VR_W-1:0] vr_11;
  logic signed [  SIG_W-1:0] sine_11;
  logic signed [  ANG_W-1:0] coarse_11;
  logic signed [ PRED_W-1:0] vpred_11;
  logic signed [    X_W-1:0] x_11;
  logic        [SLOPE_W-1:0] slope_11;

  logic signed [ PROD_W+1:0] half_rounded;
  logic signed [ PROD_W+1:0] cross_up;
  logic signed [ PROD_W+1:0] cross_down;

  logic signed [ PROD_W+1:0] pred_sum;
  logic signed [  XPROD_W:0] x_rounded_full;
  logic signed [ XRND_W-1:0] x_rounded;
  logic                      x_high;
  logic                      x_low;

  // The saturation tests compare the product with constants, in parallel
  // with the rounding subtract rather than after it.
  always_comb begin
    pred_sum = (PROD_W + 2)'(255) - (PROD_W + 2)'(prodx_10) - (PROD_W + 2)'(prody_10);
    // rnd_18(-P) = (2^17 - P) >>> 18
    x_rounded_full = ((XPROD_W + 1)'(1) <<< 17) - (XPROD_W + 1)'(xprod_10);
    x_rounded = XRND_W'(x_rounded_full >>> 18);
    x_high = xprod_10 <= XPROD_W'(X_HIGH_PROD);
    x_low = xprod_10 > XPROD_W'(X_LOW_PROD);

    // T + H = (|crossx - crossy| + H 2^17 + 2^16) >> 17, with both signs of
    // the difference summed in parallel and the sign picked after
    half_rounded = (PROD_W + 2)'({i_const.band_half, 1'b1, 16'b0});
    cross_up = (PROD_W + 2)'(crossx_10) - (PROD_W + 2)'(crossy_10) + half_rounded;
    cross_down = (PROD_W + 2)'(crossy_10) - (PROD_W + 2)'(crossx_10) + half_rounded;
  end

  always_ff @(posedge i_clk) begin
    cell_11   <= cell_10;
    k_11      <= k_10;
    vr_11     <= vr_10;
    sine_11   <= sine_10;
    coarse_11 <= coarse_10;
    vpred_11  <= PRED_W'(pred_sum >>> 9);
    slope_11  <= (crossx_10 >= crossy_10) ? SLOPE_W'(cross_up >>> 17) : SLOPE_W'(cross_down >>> 17);
    if (x_high) begin
      x_11 <= X_MAX;
    end else if (x_low) begin
      x_11 <= X_MIN;
    end else begin
      x_11 <= X_W'(x_rounded);
    end
  end

  // ===========================================================================
  // Stage 12: clamp, x test, velocity residual, band product
  // ===========================================================================
  map_cell_t                 cell_12;
  logic signed [        1:0] k_12;
  logic signed [   VR_W-1:0] vr_12;
  logic signed [  SIG_W-1:0] sine_12;
  logic signed [  ANG_W-1:0] coarse_12;
  logic signed [ DIFF_W-1:0] resid_12;
  logic signed [   XC_W-1:0] xc_12;
  logic                      x_ok_12;
  logic        [WIDEN_W-1:0] widen_12;

  logic signed [    X_W-1:0] xlim;

  always_comb begin
    xlim = X_W'($signed({1'b0, i_const.xlim}));
  end

  always_ff @(posedge i_clk) begin
    cell_12   <= cell_11;
    k_12      <= k_11;
    vr_12     <= vr_11;
    sine_12   <= sine_11;
    coarse_12 <= coarse_11;
    resid_12  <= DIFF_W'(vr_11) - DIFF_W'(vpred_11);
    if (x_11 > XC_ONE) begin
      xc_12 <= XC_W'(XC_ONE);
    end else if (x_11 < -XC_ONE) begin
      xc_12 <= XC_W'(-XC_ONE);
    end else begin
      xc_12 <= XC_W'(x_11);
    end
    x_ok_12  <= x_11 <= xlim && x_11 >= -xlim;
    widen_12 <= slope_11 * i_const.band_angle;
  end

  // ===========================================================================
  // Stage 13: band and residual magnitude
  // ===========================================================================
  map_cell_t                cell_13;
  logic signed [       1:0] k_13;
  logic signed [  VR_W-1:0] vr_13;
  logic signed [ SIG_W-1:0] sine_13;
  logic signed [ ANG_W-1:0] coarse_13;
  logic        [DIFF_W-1:0] resid_abs_13;
  logic        [BAND_W-1:0] band_13;
  logic signed [  XC_W-1:0] xc_13;
  logic                     x_ok_13;

  logic        [ WIDEN_W:0] band_sum;

  // BAND = 256 VTOL + rnd_8(widen), with VTOL moved under the rounding
  always_comb begin
    band_sum = (WIDEN_W + 1)'(widen_12) + (WIDEN_W + 1)'({i_const.vtol, 8'h80});
  end

  always_ff @(posedge i_clk) begin
    cell_13      <= cell_12;
    k_13         <= k_12;
    vr_13        <= vr_12;
    sine_13      <= sine_12;
    coarse_13    <= coarse_12;
    resid_abs_13 <= resid_12[DIFF_W-1] ? DIFF_W'(-resid_12) : DIFF_W'(resid_12);
    band_13      <= BAND_W'(band_sum >> 8);
    xc_13        <= xc_12;
    x_ok_13      <= x_ok_12;
  end

  // ===========================================================================
  // Stage 14: mover test
  // ===========================================================================
  asin_side_t             side_14;
  logic signed [XC_W-1:0] xc_14;

  always_ff @(posedge i_clk) begin
    side_14.range_bin  <= cell_13.range_bin;
    side_14.dop        <= cell_13.dop;
    side_14.power      <= cell_13.word.power;
    side_14.det        <= cell_13.word.det;
    side_14.conf       <= cell_13.word.alias_conf;
    side_14.alias_k    <= k_13;
    side_14.sine       <= sine_13;
    side_14.coarse     <= coarse_13;
    side_14.v_r        <= vr_13;
    side_14.mover      <= i_const.good && resid_abs_13 > DIFF_W'(band_13);
    side_14.x_ok       <= x_ok_13;
    side_14.row_last   <= cell_13.row_last;
    side_14.frame_last <= cell_13.frame_last;
    xc_14              <= xc_13;
  end

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], i_valid};
    end
  end

  assign o_valid = valid_r[STAGES];

  logic unused;
  assign unused = ^{i_const.tag, i_const.heading, i_const.in_range, i_const.atol, asin0_2,
                    p0_rounded[P0_W-1:VEL_W], shifted[SINE_W:SIG_W],
                    x_rounded[XRND_W-1:X_W]};
  assign o_xc = xc_14;
  assign o_side = side_14;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_log2_nd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> i_const.log2_nd >= LOG2N_W'(5) && i_const.log2_nd <= LOG2N_W'(8));

  a_allowed_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[6] |-> allowed != '0);
`endif

endmodule
