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
    localparam int unsigned THRESH_W = FACTOR_W + 4 + (1 << EXP_W) - 1,
    localparam int unsigned BUF_W    = $clog2(NUM_BUFS)
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_sample,
    input  logic [   BUF_W-1:0]                           i_bank,
    input  logic [  NUM_RX-1:0][CODE_W-1:0]               i_code,
    input  logic                                          i_chirp_end,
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
  localparam int unsigned PROD_W = FACTOR_W + 4;
  localparam logic [GROUP_W-1:0] LAST_STEP = '1;

  typedef enum logic [2:0] {
    SCAN_IDLE   = 3'd0,
    SCAN_GROUPS = 3'd1,
    SCAN_BINS   = 3'd2,
    SCAN_LEVELS = 3'd3,
    SCAN_STORE  = 3'd4
  } scan_e;

  // ===========================================================================
  // Histograms
  // ===========================================================================
  // One bank per store half, each with a count per code and per group of
  // eight codes. The bank being written and the bank being scanned are
  // always different halves.
  logic  [NUM_BUFS-1:0][ NUM_RX-1:0][ NUM_CODES-1:0][COUNT_W-1:0] hist_r;
  logic  [NUM_BUFS-1:0][ NUM_RX-1:0][NUM_GROUPS-1:0][COUNT_W-1:0] group_r;
  logic  [NUM_BUFS-1:0][COUNT_W-1:0]                              total_r;

  scan_e                                                          state_r;
  logic  [   BUF_W-1:0]                                           scan_bank_r;
  logic  [ GROUP_W-1:0]                                           step_r;
  logic  [ COUNT_W-1:0]                                           scan_total_r;
  logic  [  NUM_RX-1:0][COUNT_W-1:0]                              cum_r;
  logic  [  NUM_RX-1:0]                                           found_r;
  logic  [  NUM_RX-1:0][ CODE_W-1:0]                              median_r;
  logic                                                           enable_r;
  logic  [FACTOR_W-1:0]                                           factor_r;
  logic  [   GAP_W-1:0]                                           gap_r;

  logic  [  NUM_RX-1:0][COUNT_W-1:0]                              write_bin;
  logic  [  NUM_RX-1:0][COUNT_W-1:0]                              write_group;
  logic  [  NUM_RX-1:0][COUNT_W-1:0]                              scan_count;
  logic  [  NUM_RX-1:0][  COUNT_W:0]                              cum_next;

  always_comb begin
    for (int r = 0; r < NUM_RX; r++) begin
      write_bin[r]   = hist_r[i_bank][r][i_code[r]];
      write_group[r] = group_r[i_bank][r][i_code[r][CODE_W-1-:GROUP_W]];
      if (state_r == SCAN_GROUPS) begin
        scan_count[r] = group_r[scan_bank_r][r][step_r];
      end else begin
        scan_count[r] = hist_r[scan_bank_r][r][{median_r[r][CODE_W-1-:GROUP_W], step_r}];
      end
      cum_next[r] = {1'b0, cum_r[r]} + {1'b0, scan_count[r]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hist_r  <= '0;
      group_r <= '0;
      total_r <= '0;
    end else begin
      if (i_sample) begin
        total_r[i_bank] <= total_r[i_bank] + 1'b1;
        for (int r = 0; r < NUM_RX; r++) begin
          hist_r[i_bank][r][i_code[r]] <= write_bin[r] + 1'b1;
          group_r[i_bank][r][i_code[r][CODE_W-1-:GROUP_W]] <= write_group[r] + 1'b1;
        end
      end

      // beats of a chirp cut short by FRAME_END are dropped
      if (i_frame_end) begin
        hist_r[i_bank]  <= '0;
        group_r[i_bank] <= '0;
        total_r[i_bank] <= '0;
      end
      if (i_chirp_end) begin
        total_r[i_bank] <= '0;
      end

      if (state_r == SCAN_STORE) begin
        hist_r[scan_bank_r]  <= '0;
        group_r[scan_bank_r] <= '0;
      end
    end
  end

  // ===========================================================================
  // Median scan
  // ===========================================================================
  // Eight cycles find the group of eight codes that holds the median and
  // eight more the code within it, while the next chirp is written.
  logic  [NUM_RX-1:0][ PROD_W-1:0] prod_r;
  logic  [CODE_W-1:0]              floor_r;
  logic  [CODE_W-1:0]              floor_code;
  logic  [NUM_RX-1:0][ CODE_W-1:0] median_nxt;
  logic  [NUM_RX-1:0]              found_nxt;
  logic  [NUM_RX-1:0][COUNT_W-1:0] cum_nxt;
  logic  [NUM_RX-1:0]              crossed;
  scan_e                           state_nxt;

  always_comb begin
    state_nxt  = state_r;
    median_nxt = median_r;
    found_nxt  = found_r;
    cum_nxt    = cum_r;
    for (int r = 0; r < NUM_RX; r++) begin
      crossed[r] = {cum_next[r], 1'b0} >= (COUNT_W + 2)'(scan_total_r);
    end

    case (state_r)
      SCAN_IDLE: begin
        if (i_chirp_end) begin
          state_nxt  = SCAN_GROUPS;
          median_nxt = '0;
          found_nxt  = '0;
          cum_nxt    = '0;
        end
      end

      // the count below the median's group is kept for the second pass
      SCAN_GROUPS: begin
        for (int r = 0; r < NUM_RX; r++) begin
          if (!found_r[r]) begin
            if (crossed[r]) begin
              found_nxt[r]  = 1'b1;
              median_nxt[r] = {step_r, GROUP_W'(0)};
            end else begin
              cum_nxt[r] = cum_next[r][COUNT_W-1:0];
            end
          end
        end
        if (step_r == LAST_STEP) begin
          state_nxt = SCAN_BINS;
          found_nxt = '0;
        end
      end

      SCAN_BINS: begin
        for (int r = 0; r < NUM_RX; r++) begin
          if (!found_r[r]) begin
            cum_nxt[r] = cum_next[r][COUNT_W-1:0];
            if (crossed[r]) begin
              found_nxt[r]  = 1'b1;
              median_nxt[r] = {median_r[r][CODE_W-1-:GROUP_W], step_r};
            end
          end
        end
        if (step_r == LAST_STEP) begin
          state_nxt = SCAN_LEVELS;
        end
      end

      SCAN_LEVELS: begin
        state_nxt = SCAN_STORE;
      end

      default: begin
        state_nxt = SCAN_IDLE;
      end
    endcase

    // quietest RX of the chirp
    floor_code = median_r[0];
    for (int r = 1; r < NUM_RX; r++) begin
      if (median_r[r] < floor_code) begin
        floor_code = median_r[r];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SCAN_IDLE;
      step_r  <= '0;
      found_r <= '0;
    end else begin
      state_r <= state_nxt;
      found_r <= found_nxt;
      if (state_r == SCAN_GROUPS || state_r == SCAN_BINS) begin
        step_r <= step_r + 1'b1;
      end else begin
        step_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    median_r <= median_nxt;
    cum_r    <= cum_nxt;
    if (state_r == SCAN_IDLE && i_chirp_end) begin
      scan_bank_r  <= i_bank;
      scan_total_r <= total_r[i_bank];
      enable_r     <= i_enable;
      factor_r     <= i_factor;
      gap_r        <= i_gap;
    end
  end

  // ===========================================================================
  // Thresholds
  // ===========================================================================
  // T = F · (9 + 2f) · 2^e is the factor times the middle of the median bin.
  always_ff @(posedge i_clk) begin
    if (state_r == SCAN_LEVELS) begin
      floor_r <= floor_code;
      for (int r = 0; r < NUM_RX; r++) begin
        prod_r[r] <= factor_r * PROD_W'({median_r[r][1:0], 1'b1} + 4'd8);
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
      for (int r = 0; r < NUM_RX; r++) begin
        o_whole[scan_bank_r][r] <= enable_r &&
            (CODE_W + 1)'(median_r[r]) > (CODE_W + 1)'(floor_r) + (CODE_W + 1)'(gap_r);
        o_thresh[scan_bank_r][r] <= THRESH_W'(prod_r[r]) << median_r[r][CODE_W-1:2];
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

  a_banks_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r != SCAN_IDLE && (i_sample || i_frame_end) |-> i_bank != scan_bank_r);

  a_median_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == SCAN_BINS && step_r == LAST_STEP |=> &found_r);

  a_release_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> o_ready[i_release_bank]);

  a_total_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_sample |-> total_r[i_bank] < COUNT_W'((1 << COUNT_W) - 1));
`endif

endmodule
