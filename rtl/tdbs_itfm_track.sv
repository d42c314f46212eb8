// =============================================================================
// tdbs_itfm_track.sv : chirp level histograms and burst thresholds
// =============================================================================

module tdbs_itfm_track #(
    parameter  int unsigned NUM_RX   = 4,
    parameter  int unsigned NUM_BUFS = 2,
    parameter  int unsigned CODE_W   = 6,
    parameter  int unsigned COUNT_W  = 10,
    parameter  int unsigned FACTOR_W = 8,
    parameter  int unsigned GAP_W    = 4,
    localparam int unsigned EXP_W    = CODE_W - 2,
    localparam int unsigned THRESH_W = FACTOR_W + 6 + (1 << EXP_W) - 1,
    localparam int unsigned BUF_W    = $clog2(NUM_BUFS)
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_sample,
    input  logic [   BUF_W-1:0]                           i_bank,
    input  logic [  NUM_RX-1:0][CODE_W-1:0]               i_code,
    input  logic                                          i_chirp_end,
    input  logic                                          i_zero,
    input  logic                                          i_frame_end,
    input  logic                                          i_enable,
    input  logic [FACTOR_W-1:0]                           i_factor,
    input  logic [   GAP_W-1:0]                           i_gap,
    input  logic                                          i_release,
    input  logic [   BUF_W-1:0]                           i_release_bank,
    output logic                                          o_done,
    output logic [NUM_BUFS-1:0]                           o_ready,
    output logic [NUM_BUFS-1:0]                           o_enable,
    output logic [NUM_BUFS-1:0][NUM_RX-1:0]               o_whole,
    output logic [NUM_BUFS-1:0][NUM_RX-1:0][THRESH_W-1:0] o_thresh
);

  localparam int unsigned NUM_CODES = 1 << CODE_W;
  localparam int unsigned GROUP_W = CODE_W / 2;
  localparam int unsigned NUM_GROUPS = 1 << GROUP_W;
  localparam int unsigned GROUP_SIZE = NUM_CODES / NUM_GROUPS;
  localparam int unsigned PROD_W = FACTOR_W + 4;
  localparam int unsigned SCALED_W = PROD_W + 2;
  localparam int unsigned LEVEL_W = CODE_W + 2;
  localparam int unsigned RISE_W = LEVEL_W + 2;
  localparam int unsigned SUM_W = COUNT_W + 2;

  // quantiles taken from each RX's histogram
  localparam int unsigned NUM_QUANTS = 2;
  localparam int unsigned QUARTILE = 0;
  localparam int unsigned MEDIAN = 1;

  typedef enum logic [2:0] {
    SCAN_IDLE   = 3'd0,
    SCAN_BINS   = 3'd1,
    SCAN_LEVELS = 3'd2,
    SCAN_SHIFT  = 3'd3,
    SCAN_STORE  = 3'd4
  } scan_e;

  // ===========================================================================
  // Histogram
  // ===========================================================================
  // One count per code and per group of eight codes. A CHIRP_END takes the
  // eight counts of each RX's quartile and median groups and clears the
  // histogram in the same cycle, so the next chirp is counted from its first
  // beat.
  logic  [  NUM_RX-1:0][ NUM_CODES-1:0][   COUNT_W-1:0]              hist_r;
  logic  [  NUM_RX-1:0][NUM_GROUPS-1:0][   COUNT_W-1:0]              group_r;
  logic  [ COUNT_W-1:0]                                              total_r;
  logic  [  NUM_RX-1:0][   COUNT_W-1:0]                              write_bin;
  logic  [  NUM_RX-1:0][   COUNT_W-1:0]                              write_group;

  logic  [  NUM_RX-1:0][     SUM_W-1:0]                              group_sum;
  logic  [  NUM_RX-1:0][NUM_QUANTS-1:0]                              group_found;
  logic  [  NUM_RX-1:0][NUM_QUANTS-1:0][   COUNT_W-1:0]              group_below;
  logic  [  NUM_RX-1:0][NUM_QUANTS-1:0][   GROUP_W-1:0]              quant_group;
  logic  [  NUM_RX-1:0][NUM_QUANTS-1:0][GROUP_SIZE-1:0][COUNT_W-1:0] group_bins;

  scan_e                                                             state_r;
  logic  [   BUF_W-1:0]                                              scan_bank_r;
  logic  [ COUNT_W-1:0]                                              scan_total_r;
  logic  [  NUM_RX-1:0][NUM_QUANTS-1:0][   GROUP_W-1:0]              group_idx_r;
  logic  [  NUM_RX-1:0][NUM_QUANTS-1:0][GROUP_SIZE-1:0][COUNT_W-1:0] bins_r;
  logic  [  NUM_RX-1:0][NUM_QUANTS-1:0][   COUNT_W-1:0]              below_r;
  logic                                                              zero_r;
  logic                                                              enable_r;
  logic  [FACTOR_W-1:0]                                              factor_r;
  logic  [   GAP_W-1:0]                                              gap_r;

  // a quantile's group is the first at which the scaled running sum reaches the total
  always_comb begin
    for (int r = 0; r < NUM_RX; r++) begin
      write_bin[r]   = hist_r[r][i_code[r]];
      write_group[r] = group_r[r][i_code[r][CODE_W-1-:GROUP_W]];

      group_sum[r]   = '0;
      group_found[r] = '0;
      quant_group[r] = '1;
      group_below[r] = '0;
      for (int k = 0; k < NUM_GROUPS; k++) begin
        if (!group_found[r][QUARTILE] &&
            {group_sum[r] + SUM_W'(group_r[r][k]), 2'b0} >= (SUM_W + 2)'(total_r)) begin
          group_found[r][QUARTILE] = 1'b1;
          quant_group[r][QUARTILE] = GROUP_W'(k);
          group_below[r][QUARTILE] = COUNT_W'(group_sum[r]);
        end
        if (!group_found[r][MEDIAN] &&
            {group_sum[r] + SUM_W'(group_r[r][k]), 1'b0} >= (SUM_W + 1)'(total_r)) begin
          group_found[r][MEDIAN] = 1'b1;
          quant_group[r][MEDIAN] = GROUP_W'(k);
          group_below[r][MEDIAN] = COUNT_W'(group_sum[r]);
        end
        group_sum[r] = group_sum[r] + SUM_W'(group_r[r][k]);
      end

      for (int q = 0; q < NUM_QUANTS; q++) begin
        for (int b = 0; b < GROUP_SIZE; b++) begin
          group_bins[r][q][b] = hist_r[r][{quant_group[r][q], GROUP_W'(b)}];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_r  <= '0;
      group_r <= '0;
      total_r <= '0;
    end else if (i_chirp_end || i_frame_end) begin
      hist_r  <= '0;
      group_r <= '0;
      total_r <= '0;
    end else if (i_sample) begin
      total_r <= total_r + 1'b1;
      for (int r = 0; r < NUM_RX; r++) begin
        hist_r[r][i_code[r]] <= write_bin[r] + 1'b1;
        group_r[r][i_code[r][CODE_W-1-:GROUP_W]] <= write_group[r] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SCAN_IDLE && i_chirp_end) begin
      scan_bank_r  <= i_bank;
      scan_total_r <= total_r;
      zero_r       <= i_zero;
      enable_r     <= i_enable;
      factor_r     <= i_factor;
      gap_r        <= i_gap;
      group_idx_r  <= quant_group;
      bins_r       <= group_bins;
      below_r      <= group_below;
    end
  end

  // ===========================================================================
  // Quantile scan
  // ===========================================================================
  logic  [NUM_RX-1:0][    CODE_W-1:0]              quart_r;
  logic  [NUM_RX-1:0][    CODE_W-1:0]              median_r;
  logic  [NUM_RX-1:0][NUM_QUANTS-1:0][  SUM_W-1:0] bin_sum;
  logic  [NUM_RX-1:0][NUM_QUANTS-1:0]              bin_found;
  logic  [NUM_RX-1:0][NUM_QUANTS-1:0][GROUP_W-1:0] quant_bin;
  logic  [NUM_RX-1:0][NUM_QUANTS-1:0][  SUM_W+1:0] bin_scaled;
  scan_e                                           state_nxt;

  always_comb begin
    case (state_r)
      SCAN_IDLE:   state_nxt = i_chirp_end ? SCAN_BINS : SCAN_IDLE;
      SCAN_BINS:   state_nxt = SCAN_LEVELS;
      SCAN_LEVELS: state_nxt = SCAN_SHIFT;
      SCAN_SHIFT:  state_nxt = SCAN_STORE;
      default:     state_nxt = SCAN_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SCAN_IDLE;
    end else begin
      state_r <= state_nxt;
    end
  end

  // the quantile code within its group, from the counts below the group
  always_comb begin
    for (int r = 0; r < NUM_RX; r++) begin
      for (int q = 0; q < NUM_QUANTS; q++) begin
        bin_sum[r][q]   = SUM_W'(below_r[r][q]);
        bin_found[r][q] = 1'b0;
        quant_bin[r][q] = '1;
        for (int b = 0; b < GROUP_SIZE; b++) begin
          bin_sum[r][q] = bin_sum[r][q] + SUM_W'(bins_r[r][q][b]);
          bin_scaled[r][q] = q == QUARTILE ? {bin_sum[r][q], 2'b0} : {1'b0, bin_sum[r][q], 1'b0};
          if (!bin_found[r][q] && bin_scaled[r][q] >= (SUM_W + 2)'(scan_total_r)) begin
            bin_found[r][q] = 1'b1;
            quant_bin[r][q] = GROUP_W'(b);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SCAN_BINS) begin
      for (int r = 0; r < NUM_RX; r++) begin
        quart_r[r]  <= {group_idx_r[r][QUARTILE], quant_bin[r][QUARTILE]};
        median_r[r] <= {group_idx_r[r][MEDIAN], quant_bin[r][MEDIAN]};
      end
    end
  end

  // ===========================================================================
  // Running level
  // ===========================================================================
  // The levels are quarter codes of the quartile and outlive FRAME_END. An
  // RX zeroed whole creeps up by one quarter code while it stays G under its
  // quartile, so a lasting rise of the scene is taken up while a burst over
  // most of the chirp, with its median far above the quartile, stays zeroed.
  logic [NUM_RX-1:0][LEVEL_W-1:0] level_r;
  logic [NUM_RX-1:0]              level_set_r;
  logic [NUM_RX-1:0][LEVEL_W-1:0] level_nxt;
  logic [NUM_RX-1:0]              level_set_nxt;
  logic [NUM_RX-1:0][ RISE_W-1:0] level_step;
  logic [NUM_RX-1:0][LEVEL_W-1:0] quart_level;
  logic [NUM_RX-1:0]              rise;
  logic [NUM_RX-1:0]              whole_r;

  always_comb begin
    level_nxt     = level_r;
    level_set_nxt = level_set_r;
    for (int r = 0; r < NUM_RX; r++) begin
      quart_level[r] = {quart_r[r], 2'b0};
      rise[r] = level_set_r[r] &&
          RISE_W'({median_r[r], 2'b0}) > RISE_W'(level_r[r]) + RISE_W'({gap_r, 2'b0});
      level_step[r] = RISE_W'($signed(RISE_W'(quart_level[r]) - RISE_W'(level_r[r])) >>> 2);

      if (state_r == SCAN_STORE && !zero_r) begin
        if (!whole_r[r]) begin
          level_set_nxt[r] = 1'b1;
          if (level_set_r[r]) begin
            level_nxt[r] = level_r[r] + LEVEL_W'(level_step[r]);
          end else begin
            level_nxt[r] = quart_level[r];
          end
        end else if (RISE_W'(level_r[r]) + RISE_W'(gap_r) < RISE_W'(quart_level[r])) begin
          level_nxt[r] = level_r[r] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r     <= '0;
      level_set_r <= '0;
    end else begin
      level_r     <= level_nxt;
      level_set_r <= level_set_nxt;
    end
  end

  // ===========================================================================
  // Thresholds
  // ===========================================================================
  // T = min(2 F (9 + 2 fm) 2^em, 3 F (9 + 2 fq) 2^eq) over the median and
  // quartile bins.
  logic [NUM_RX-1:0][  PROD_W-1:0] prod_med_r;
  logic [NUM_RX-1:0][  PROD_W-1:0] prod_quart_r;
  logic [NUM_RX-1:0][SCALED_W-1:0] scaled_med;
  logic [NUM_RX-1:0][SCALED_W-1:0] scaled_quart;
  logic [NUM_RX-1:0][THRESH_W-1:0] thresh_med_r;
  logic [NUM_RX-1:0][THRESH_W-1:0] thresh_quart_r;

  always_ff @(posedge i_clk) begin
    if (state_r == SCAN_LEVELS) begin
      whole_r <= {NUM_RX{enable_r}} & rise;
      for (int r = 0; r < NUM_RX; r++) begin
        prod_med_r[r]   <= factor_r * PROD_W'({median_r[r][1:0], 1'b1} + 4'd8);
        prod_quart_r[r] <= factor_r * PROD_W'({quart_r[r][1:0], 1'b1} + 4'd8);
      end
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RX; r++) begin
      scaled_med[r]   = {1'b0, prod_med_r[r], 1'b0};
      scaled_quart[r] = SCALED_W'({prod_quart_r[r], 1'b0}) + SCALED_W'(prod_quart_r[r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SCAN_SHIFT) begin
      for (int r = 0; r < NUM_RX; r++) begin
        thresh_med_r[r]   <= THRESH_W'(scaled_med[r]) << median_r[r][CODE_W-1:2];
        thresh_quart_r[r] <= THRESH_W'(scaled_quart[r]) << quart_r[r][CODE_W-1:2];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ready <= '0;
    end else begin
      if (i_release) begin
        o_ready[i_release_bank] <= 1'b0;
      end
      if (state_r == SCAN_STORE) begin
        o_ready[scan_bank_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == SCAN_STORE) begin
      o_enable[scan_bank_r] <= enable_r;
      o_whole[scan_bank_r]  <= whole_r;
      for (int r = 0; r < NUM_RX; r++) begin
        o_thresh[scan_bank_r][r] <= thresh_med_r[r] < thresh_quart_r[r] ?
            thresh_med_r[r] : thresh_quart_r[r];
      end
    end
  end

  assign o_done = state_r == SCAN_STORE;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_sample, i_chirp_end, i_frame_end}
  ));

  // a chirp closes only once the previous scan is done
  a_scan_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_chirp_end |-> state_r == SCAN_IDLE);

  a_release_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> o_ready[i_release_bank]);

  a_total_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_sample |-> total_r < COUNT_W'((1 << COUNT_W) - 1));

  a_quartile_below_median :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == SCAN_LEVELS |-> quart_r[0] <= median_r[0]);

  a_level_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   level_set_r[0] |-> level_r[0] <= LEVEL_W'(4 * (NUM_CODES - 1)));
`endif

endmodule
