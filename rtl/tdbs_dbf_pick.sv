// =============================================================================
// tdbs_dbf_pick.sv : hypothesis choice and interpolated peak
// =============================================================================

module tdbs_dbf_pick
  import tdbs_pkg::*;
  import tdbs_dbf_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_clear,
    input  logic                   i_valid,
    input  hyp_peak_t              i_peaks [LANES][HYPS],
    input  cell_info_t             i_cell,
    input  logic       [LOG_W-1:0] i_margin,
    output logic                   o_valid,
    output beam_res_t              o_res   [LANES],
    output cell_info_t             o_cell,
    output logic                   o_busy
);

  localparam int QUO_BITS = 5;
  localparam int NUM_W = LOG_W + 1;
  localparam int DEN_W = LOG_W + 3;
  localparam int REM_W = LOG_W + 7;
  localparam int STAGES = 4 + QUO_BITS + 1;
  localparam logic [QUO_BITS:0] DELTA_MAX = 6'd32;

  // ===========================================================================
  // Control pipeline
  // ===========================================================================
  logic       [STAGES-1:0] valid_r;
  cell_info_t              cell_r   [STAGES];
  logic       [ LOG_W-1:0] margin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    cell_r[0] <= i_cell;
    if (i_valid) begin
      margin_r <= i_margin;
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      cell_r[stage] <= cell_r[stage-1];
    end
  end

  // ===========================================================================
  // Lane datapaths
  // ===========================================================================
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    // stage 1: peak comparisons
    hyp_peak_t                    peaks_1  [      HYPS];
    logic                         ge01_1;
    logic                         ge02_1;
    logic                         ge12_1;

    // stage 2: winner and runner-up
    logic        [     LOG_W-1:0] below_2;
    logic        [     LOG_W-1:0] center_2;
    logic        [     LOG_W-1:0] above_2;
    logic        [     LOG_W-1:0] next_2;
    logic        [BEAM_BIN_W-1:0] bin_2;
    logic signed [           1:0] alias_2;
    logic                         multi_2;

    // stage 3: numerator and denominator
    logic        [     LOG_W-1:0] mag_3;
    logic                         neg_3;
    logic        [     DEN_W-1:0] den_3;
    logic        [BEAM_BIN_W-1:0] bin_3;
    logic signed [           1:0] alias_3;
    logic                         conf_3;

    // stages 4 to 9: saturation check and restoring division
    logic        [     REM_W-1:0] rem_r    [QUO_BITS+1];
    logic        [     DEN_W-1:0] den_r    [QUO_BITS+1];
    logic        [  QUO_BITS-1:0] quo_r    [QUO_BITS+1];
    logic                         over_r   [QUO_BITS+1];
    logic                         neg_r    [QUO_BITS+1];
    logic        [BEAM_BIN_W-1:0] bin_r    [QUO_BITS+1];
    logic signed [           1:0] alias_r  [QUO_BITS+1];
    logic                         conf_r   [QUO_BITS+1];

    beam_res_t                    res_r;

    always_ff @(posedge i_clk) begin
      peaks_1 <= i_peaks[lane];
      ge01_1  <= i_peaks[lane][0].power >= i_peaks[lane][1].power;
      ge02_1  <= i_peaks[lane][0].power >= i_peaks[lane][2].power;
      ge12_1  <= i_peaks[lane][1].power >= i_peaks[lane][2].power;
    end

    // ties go to k = 0, then +1, then -1
    always_ff @(posedge i_clk) begin
      logic [1:0] win;
      logic [1:0] next;
      win  = 2'd0;
      next = 2'd0;
      case (cell_r[0].n_tx)
        2'd2: begin
          win  = ge01_1 ? 2'd0 : 2'd1;
          next = ge01_1 ? 2'd1 : 2'd0;
        end
        2'd3: begin
          if (ge01_1 && ge02_1) begin
            win  = 2'd0;
            next = ge12_1 ? 2'd1 : 2'd2;
          end else if (ge12_1) begin
            win  = 2'd1;
            next = ge02_1 ? 2'd0 : 2'd2;
          end else begin
            win  = 2'd2;
            next = ge01_1 ? 2'd0 : 2'd1;
          end
        end
        default: ;
      endcase
      below_2  <= peaks_1[win].below;
      center_2 <= peaks_1[win].center;
      above_2  <= peaks_1[win].above;
      bin_2    <= peaks_1[win].bin;
      next_2   <= peaks_1[next].center;
      alias_2  <= (win == 2'd2) ? -2'sd1 : $signed({1'b0, win[0]});
      multi_2  <= cell_r[0].n_tx != 2'd1;
    end

    // the peak bin is the maximum, so 2c - a - e is never negative
    always_ff @(posedge i_clk) begin
      logic signed [NUM_W-1:0] num;
      logic [NUM_W:0] curve;
      num   = NUM_W'(above_2) - NUM_W'(below_2);
      curve = {center_2, 1'b0} - (NUM_W + 1)'(below_2) - (NUM_W + 1)'(above_2);
      neg_3   <= num < 0;
      mag_3   <= (num < 0) ? LOG_W'(-num) : LOG_W'(num);
      den_3   <= {curve, 1'b0};
      bin_3   <= bin_2;
      alias_3 <= alias_2;
      conf_3  <= multi_2 && (center_2 - next_2) > margin_r;
    end

    // stage 4: saturate at 32 when 64 |num| >= 32 den
    always_ff @(posedge i_clk) begin
      rem_r[0]   <= REM_W'({mag_3, 6'b0});
      den_r[0]   <= den_3;
      quo_r[0]   <= '0;
      over_r[0]  <= {mag_3, 1'b0} >= (LOG_W + 1)'(den_3);
      neg_r[0]   <= neg_3;
      bin_r[0]   <= bin_3;
      alias_r[0] <= alias_3;
      conf_r[0]  <= conf_3;
    end

    // stages 5 to 9: one quotient bit each
    for (genvar step = 1; step <= QUO_BITS; step++) begin : g_div
      localparam int SHIFT = QUO_BITS - step;
      logic [REM_W:0] trial;
      assign trial = (REM_W + 1)'(den_r[step-1]) << SHIFT;

      always_ff @(posedge i_clk) begin
        if ((REM_W + 1)'(rem_r[step-1]) >= trial) begin
          rem_r[step] <= REM_W'((REM_W + 1)'(rem_r[step-1]) - trial);
          quo_r[step] <= quo_r[step-1] | QUO_BITS'(1 << SHIFT);
        end else begin
          rem_r[step] <= rem_r[step-1];
          quo_r[step] <= quo_r[step-1];
        end
        den_r[step]   <= den_r[step-1];
        over_r[step]  <= over_r[step-1];
        neg_r[step]   <= neg_r[step-1];
        bin_r[step]   <= bin_r[step-1];
        alias_r[step] <= alias_r[step-1];
        conf_r[step]  <= conf_r[step-1];
      end
    end

    // stage 10: SINE = 64 b_s + delta
    always_ff @(posedge i_clk) begin
      logic [QUO_BITS:0] delta;
      logic signed [SINE_W-1:0] coarse;
      if (den_r[QUO_BITS] == '0) begin
        delta = '0;
      end else if (over_r[QUO_BITS]) begin
        delta = DELTA_MAX;
      end else begin
        delta = {1'b0, quo_r[QUO_BITS]};
      end
      coarse = {{(SINE_W - BEAM_BIN_W - 6) {bin_r[QUO_BITS][BEAM_BIN_W-1]}}, bin_r[QUO_BITS], 6'b0};
      res_r.sine      <= neg_r[QUO_BITS] ? coarse - SINE_W'(delta) : coarse + SINE_W'(delta);
      res_r.alias_idx <= alias_r[QUO_BITS];
      res_r.conf      <= conf_r[QUO_BITS];
    end

    assign o_res[lane] = res_r;
  end

  assign o_valid = valid_r[STAGES-1];
  assign o_cell  = cell_r[STAGES-1];
  assign o_busy  = |valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    a_center_is_peak :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     valid_r[1] |-> g_lane[lane].center_2 >= g_lane[lane].below_2 &&
                                    g_lane[lane].center_2 >= g_lane[lane].above_2);

    a_quotient_below_limit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     valid_r[3] && !g_lane[lane].over_r[0] |->
                     g_lane[lane].rem_r[0] < (REM_W'(g_lane[lane].den_r[0]) << QUO_BITS));
  end
`endif

endmodule
