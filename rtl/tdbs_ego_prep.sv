// =============================================================================
// tdbs_ego_prep.sv : detection unwrap and fit-list entries
// =============================================================================

module tdbs_ego_prep
  import tdbs_pkg::*;
  import tdbs_ego_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_flush,
    input  logic                              i_start,
    input  logic        [          CNT_W-1:0] i_count,
    input  logic        [        LOG2N_W-1:0] i_log2_nd,
    input  logic        [          NTX_W-1:0] i_n_tx,
    input  logic        [          VEL_W-1:0] i_span,
    input  logic                              i_pred,
    input  logic signed [          V10_W-1:0] i_vx10,
    input  logic signed [          V10_W-1:0] i_vy10,
    output logic                              o_rd_en,
    output logic        [$clog2(MAX_DET)-1:0] o_rd_addr,
    input  logic        [               31:0] i_rd_word,
    input  logic        [          DOP_W-1:0] i_rd_dop,
    output logic                              o_valid,
    output fit_entry_t                        o_entry,
    output logic                              o_done,
    output logic                              o_idle
);

  localparam int STAGES = 9;
  localparam int ADDR_W = $clog2(MAX_DET);
  localparam int DS_W = DOP_W + 2;
  localparam int SPAN_W = VEL_W + 1;
  localparam int P0_W = DS_W + SPAN_W;
  localparam int V_W = 26;
  localparam int PROD_W = V10_W + COS_W + 2;
  localparam int PRED_W = PROD_W + 1;
  localparam int DIFF_W = 28;
  localparam int SHIFTED_W = SINE_W + 2;
  localparam int WR_W = V_W - 7;

  localparam logic signed [W_W-1:0] W_MAX = W_W'((1 << (W_W - 1)) - 1);
  localparam logic signed [W_W-1:0] W_MIN = W_W'(-(1 << (W_W - 1)));

  // ===========================================================================
  // Read sequencing
  // ===========================================================================
  // valid_r[0] marks read data from the list, valid_r[k] the stage-k registers.
  logic             busy_r;
  logic [CNT_W-1:0] issued_r;
  logic [CNT_W-1:0] count_r;
  logic [ STAGES:0] valid_r;
  logic             issue;
  logic             done_r;

  assign issue = busy_r && issued_r != count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r   <= 1'b0;
      issued_r <= '0;
      count_r  <= '0;
      valid_r  <= '0;
      done_r   <= 1'b0;
    end else if (i_flush) begin
      busy_r   <= 1'b0;
      issued_r <= '0;
      valid_r  <= '0;
      done_r   <= 1'b0;
    end else begin
      valid_r <= {valid_r[STAGES-1:0], issue};
      done_r  <= 1'b0;
      if (i_start) begin
        busy_r   <= 1'b1;
        issued_r <= '0;
        count_r  <= i_count;
      end else if (busy_r && !issue && valid_r == '0) begin
        busy_r <= 1'b0;
        done_r <= 1'b1;
      end else if (issue) begin
        issued_r <= issued_r + 1'b1;
      end
    end
  end

  assign o_rd_en   = issue;
  assign o_rd_addr = ADDR_W'(issued_r);

  // ===========================================================================
  // Stage 1: decode the stored word
  // ===========================================================================
  cell_t                    word;
  logic        [   DOP_W:0] n_d;
  logic signed [  DS_W-1:0] ds_1;
  logic signed [SINE_W-1:0] sine_1;
  logic        [ SIG_W-1:0] abs0_1;
  logic signed [ SIG_W-1:0] wrap0_1;
  logic signed [       1:0] ks_1;
  logic                     conf_1;
  logic                     det_1;

  assign word = cell_t'(i_rd_word);
  assign n_d  = (DOP_W + 1)'(1) << i_log2_nd;

  always_ff @(posedge i_clk) begin
    logic signed [SIG_W-1:0] wrapped;
    wrapped = word.sine[SIG_W-1:0];
    if ({1'b0, i_rd_dop} >= (n_d >> 1)) begin
      ds_1 <= DS_W'($signed({2'b0, i_rd_dop})) - DS_W'($signed({1'b0, n_d}));
    end else begin
      ds_1 <= DS_W'($signed({2'b0, i_rd_dop}));
    end
    sine_1  <= word.sine;
    wrap0_1 <= wrapped;
    abs0_1  <= wrapped[SIG_W-1] ? SIG_W'(-(SIG_W + 1)'(wrapped)) : SIG_W'(wrapped);
    case (word.alias_idx)
      2'b01:   ks_1 <= 2'sd1;
      2'b11:   ks_1 <= -2'sd1;
      default: ks_1 <= 2'sd0;
    endcase
    conf_1 <= word.alias_conf;
    det_1  <= word.det;
  end

  // ===========================================================================
  // Stage 2: base velocity product, cosine of the stored sine
  // ===========================================================================
  logic signed [  P0_W-1:0] p0_2;
  logic        [ COS_W-1:0] cos0_2;
  logic signed [SINE_W-1:0] sine_2;
  logic signed [ SIG_W-1:0] wrap0_2;
  logic signed [       1:0] ks_2;
  logic                     conf_2;
  logic                     det_2;
  logic        [ COS_W-1:0] cos_c;
  logic        [ SIG_W-1:0] abs_8;

  tdbs_ego_cos_rom u_cos (
      .i_clk   (i_clk),
      .i_en_a  (valid_r[1]),
      .i_addr_a(abs0_1),
      .o_cos_a (cos0_2),
      .i_en_b  (valid_r[8]),
      .i_addr_b(abs_8),
      .o_cos_b (cos_c)
  );

  always_ff @(posedge i_clk) begin
    p0_2    <= ds_1 * $signed({1'b0, i_span});
    sine_2  <= sine_1;
    wrap0_2 <= wrap0_1;
    ks_2    <= ks_1;
    conf_2  <= conf_1;
    det_2   <= det_1;
  end

  // ===========================================================================
  // Stage 3: v_0 and the prediction products
  // ===========================================================================
  logic signed [   V_W-1:0] v0_3;
  logic signed [PROD_W-1:0] prodx_3;
  logic signed [PROD_W-1:0] prody_3;
  logic signed [SINE_W-1:0] sine_3;
  logic signed [       1:0] ks_3;
  logic                     conf_3;
  logic                     det_3;
  logic signed [  P0_W-1:0] p0_rounded;

  always_comb begin
    p0_rounded = (p0_2 + (P0_W'(1) <<< (i_log2_nd - 1'b1))) >>> i_log2_nd;
  end

  always_ff @(posedge i_clk) begin
    v0_3    <= V_W'(p0_rounded);
    prodx_3 <= i_vx10 * $signed({1'b0, cos0_2});
    prody_3 <= i_vy10 * $signed({wrap0_2, 5'b0});
    sine_3  <= sine_2;
    ks_3    <= ks_2;
    conf_3  <= conf_2;
    det_3   <= det_2;
  end

  // ===========================================================================
  // Stage 4: prediction sum and the three candidates
  // ===========================================================================
  logic signed [PRED_W-1:0] pred_4;
  logic signed [   V_W-1:0] cand_4 [3];
  logic signed [SINE_W-1:0] sine_4;
  logic signed [       1:0] ks_4;
  logic                     conf_4;
  logic                     det_4;

  // candidate index 0, 1, 2 holds k = 0, +1, -1
  always_ff @(posedge i_clk) begin
    pred_4    <= PRED_W'(prodx_3) + PRED_W'(prody_3) + PRED_W'(256);
    cand_4[0] <= v0_3;
    cand_4[1] <= v0_3 + V_W'($signed({1'b0, i_span}));
    cand_4[2] <= v0_3 - V_W'($signed({1'b0, i_span}));
    sine_4    <= sine_3;
    ks_4      <= ks_3;
    conf_4    <= conf_3;
    det_4     <= det_3;
  end

  // ===========================================================================
  // Stage 5: distance to the prediction, signed
  // ===========================================================================
  // v_p0 is the negated rounded sum, so v_k - v_p0 adds it back.
  logic signed [DIFF_W-1:0] diff_5 [3];
  logic signed [   V_W-1:0] cand_5 [3];
  logic signed [SINE_W-1:0] sine_5;
  logic signed [       1:0] ks_5;
  logic                     conf_5;
  logic                     det_5;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 3; k++) begin
      diff_5[k] <= DIFF_W'(cand_4[k]) + DIFF_W'(pred_4 >>> 9);
    end
    cand_5 <= cand_4;
    sine_5 <= sine_4;
    ks_5   <= ks_4;
    conf_5 <= conf_4;
    det_5  <= det_4;
  end

  // ===========================================================================
  // Stage 6: distance magnitudes
  // ===========================================================================
  logic        [DIFF_W-1:0] dist_6 [3];
  logic signed [   V_W-1:0] cand_6 [3];
  logic signed [SINE_W-1:0] sine_6;
  logic signed [       1:0] ks_6;
  logic                     conf_6;
  logic                     det_6;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 3; k++) begin
      dist_6[k] <= diff_5[k][DIFF_W-1] ? DIFF_W'(-diff_5[k]) : DIFF_W'(diff_5[k]);
    end
    cand_6 <= cand_5;
    sine_6 <= sine_5;
    ks_6   <= ks_5;
    conf_6 <= conf_5;
    det_6  <= det_5;
  end

  // ===========================================================================
  // Stage 7: alias choice
  // ===========================================================================
  logic signed [       1:0] k_7;
  logic signed [   V_W-1:0] v_7;
  logic        [DIFF_W-1:0] dist_7;
  logic signed [SINE_W-1:0] sine_7;
  logic signed [       1:0] ks_7;
  logic                     det_7;
  logic        [       2:0] allowed;
  logic        [       1:0] choice;

  always_comb begin
    logic [DIFF_W-1:0] best;
    if (conf_6 && i_n_tx == NTX_W'(3)) begin
      allowed = {ks_6 == -2'sd1, ks_6 == 2'sd1, ks_6 == 2'sd0};
    end else if (conf_6 && i_n_tx == NTX_W'(2)) begin
      allowed = {ks_6 != 2'sd0, ks_6 != 2'sd0, ks_6 == 2'sd0};
    end else begin
      allowed = 3'b111;
    end

    // order 0, +1, -1 so that ties keep the earlier candidate
    choice = 2'd0;
    best   = dist_6[0];
    if (allowed[1] && (!allowed[0] || dist_6[1] < best)) begin
      choice = 2'd1;
      best   = dist_6[1];
    end
    if (allowed[2] && (!(allowed[0] || allowed[1]) || dist_6[2] < best)) begin
      choice = 2'd2;
    end
    if (!i_pred) begin
      choice = (ks_6 == 2'sd1) ? 2'd1 : (ks_6 == -2'sd1) ? 2'd2 : 2'd0;
    end
  end

  always_ff @(posedge i_clk) begin
    k_7    <= (choice == 2'd1) ? 2'sd1 : (choice == 2'd2) ? -2'sd1 : 2'sd0;
    v_7    <= cand_6[choice];
    dist_7 <= dist_6[choice];
    sine_7 <= sine_6;
    ks_7   <= ks_6;
    det_7  <= det_6;
  end

  // ===========================================================================
  // Stage 8: coarse-sine shift, rounding to Q8.8, usable tests
  // ===========================================================================
  logic signed [    SIG_W-1:0] sigma_8;
  logic signed [      W_W-1:0] w_8;
  logic                        near_8;
  logic                        det_8;
  logic signed [          1:0] h;
  logic signed [SHIFTED_W-1:0] shifted;
  logic        [          2:0] gap;
  logic signed [     WR_W-1:0] w_round;

  always_comb begin
    gap = 3'(4'(k_7) - 4'(ks_7));
    h   = 2'sd0;
    if (i_n_tx == NTX_W'(3)) begin
      case (gap)
        3'b110, 3'b001: h = 2'sd1;
        3'b111, 3'b010: h = -2'sd1;
        default:        h = 2'sd0;
      endcase
    end else if (i_n_tx == NTX_W'(2)) begin
      h = gap[0] ? 2'sd1 : 2'sd0;
    end

    case (h)
      2'sd1:   shifted = SHIFTED_W'(sine_7) - SHIFTED_W'(i_n_tx == NTX_W'(3) ? 171 : 256);
      -2'sd1:  shifted = SHIFTED_W'(sine_7) + SHIFTED_W'(171);
      default: shifted = SHIFTED_W'(sine_7);
    endcase

    w_round = WR_W'((v_7 + V_W'(128)) >>> 8);
  end

  always_ff @(posedge i_clk) begin
    logic signed [SIG_W-1:0] sigma;
    sigma = shifted[SIG_W-1:0];
    sigma_8 <= sigma;
    abs_8   <= sigma[SIG_W-1] ? SIG_W'(-(SIG_W + 1)'(sigma)) : SIG_W'(sigma);
    if (w_round > WR_W'(W_MAX)) begin
      w_8 <= W_MAX;
    end else if (w_round < WR_W'(W_MIN)) begin
      w_8 <= W_MIN;
    end else begin
      w_8 <= W_W'(w_round);
    end
    near_8 <= !i_pred || ({dist_7, 2'b0} <= (DIFF_W + 2)'(i_span));
    det_8  <= det_7;
  end

  // ===========================================================================
  // Stage 9: cosine of the shifted sine
  // ===========================================================================
  logic signed [SIG_W-1:0] sigma_9;
  logic signed [  W_W-1:0] w_9;
  logic                    usable_9;

  always_ff @(posedge i_clk) begin
    sigma_9  <= sigma_8;
    w_9      <= w_8;
    usable_9 <= det_8 && near_8 && abs_8 <= SIG_W'(SINE_LIM);
  end

  assign o_valid   = valid_r[STAGES] && usable_9;
  assign o_entry.c = cos_c;
  assign o_entry.s = sigma_9;
  assign o_entry.w = w_9;
  assign o_done    = done_r;
  assign o_idle    = !busy_r && !done_r;

  logic unused;
  assign unused = ^{word.power, pred_4[8:0], p0_rounded[P0_W-1:V_W], shifted[SHIFTED_W-1:SIG_W]};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && !i_flush |-> !busy_r);

  a_done_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> valid_r == '0);

  a_entry_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid |-> o_entry.s <= SIG_W'(SINE_LIM) && o_entry.s >= -SIG_W'(SINE_LIM));
`endif

endmodule
