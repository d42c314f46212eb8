// =============================================================================
// tdbs_dbf_beam_peak.sv : group maxima and hypothesis peaks of one lane
// =============================================================================

module tdbs_dbf_beam_peak
  import tdbs_pkg::*;
  import tdbs_dbf_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_clear,
    input  logic      [POW_W-1:0] i_power[GROUP_BINS],
    input  logic      [LOG_W-1:0] i_log  [GROUP_BINS],
    input  logic                  i_valid,
    input  logic      [      1:0] i_hyp,
    input  logic      [      1:0] i_group,
    input  logic                  i_done,
    output hyp_peak_t             o_peaks[      HYPS]
);

  // ===========================================================================
  // Stages N to P: group maximum, earlier bin on a tie
  // ===========================================================================
  logic [POW_W-1:0] max1_val_n [GROUP_BINS/2];
  logic [      2:0] max1_idx_n [GROUP_BINS/2];
  logic [POW_W-1:0] max2_val_o [GROUP_BINS/4];
  logic [      2:0] max2_idx_o [GROUP_BINS/4];
  logic [POW_W-1:0] max3_val_p;
  logic [      2:0] max3_idx_p;
  logic [LOG_W-1:0] log_p      [  GROUP_BINS];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < GROUP_BINS / 2; i++) begin
      if (i_power[2*i] >= i_power[2*i+1]) begin
        max1_val_n[i] <= i_power[2*i];
        max1_idx_n[i] <= 3'(2 * i);
      end else begin
        max1_val_n[i] <= i_power[2*i+1];
        max1_idx_n[i] <= 3'(2 * i + 1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < GROUP_BINS / 4; i++) begin
      if (max1_val_n[2*i] >= max1_val_n[2*i+1]) begin
        max2_val_o[i] <= max1_val_n[2*i];
        max2_idx_o[i] <= max1_idx_n[2*i];
      end else begin
        max2_val_o[i] <= max1_val_n[2*i+1];
        max2_idx_o[i] <= max1_idx_n[2*i+1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    log_p <= i_log;
    if (max2_val_o[0] >= max2_val_o[1]) begin
      max3_val_p <= max2_val_o[0];
      max3_idx_p <= max2_idx_o[0];
    end else begin
      max3_val_p <= max2_val_o[1];
      max3_idx_p <= max2_idx_o[1];
    end
  end

  // ===========================================================================
  // Stage Q: running peak of the hypothesis
  // ===========================================================================
  logic      [     POW_W-1:0] best_val_r;
  logic      [BEAM_BIN_W-1:0] best_bin_r;
  logic      [     POW_W-1:0] best_val_nxt;
  logic      [BEAM_BIN_W-1:0] best_bin_nxt;
  logic      [     LOG_W-1:0] first_log_r;
  logic      [     LOG_W-1:0] prev_log_r;
  logic      [     LOG_W-1:0] below_r;
  logic      [     LOG_W-1:0] center_r;
  logic      [     LOG_W-1:0] above_r;
  logic      [     LOG_W-1:0] below_nxt;
  logic      [     LOG_W-1:0] center_nxt;
  logic      [     LOG_W-1:0] above_nxt;
  logic                       below_pending_r;
  logic                       above_pending_r;
  logic                       below_pending_nxt;
  logic                       above_pending_nxt;
  hyp_peak_t                  peak_r            [HYPS];
  hyp_peak_t                  peaks_r           [HYPS];

  always_comb begin
    best_val_nxt = best_val_r;
    best_bin_nxt = best_bin_r;
    if (i_group == 2'd0 || max3_val_p > best_val_r) begin
      best_val_nxt = max3_val_p;
      best_bin_nxt = {i_group, max3_idx_p};
    end
  end

  // Log powers either side of the running peak. A neighbour in the next
  // group is filled in one group later, and bin 31 (below a peak at bin 0)
  // only when the last group arrives.
  always_comb begin
    logic [2:0] index;
    logic       first_group;
    logic       last_group;
    index             = max3_idx_p;
    first_group       = i_group == 2'd0;
    last_group        = i_group == 2'd3;
    below_nxt         = below_r;
    center_nxt        = center_r;
    above_nxt         = above_r;
    below_pending_nxt = below_pending_r && !last_group;
    above_pending_nxt = 1'b0;
    if (above_pending_r) begin
      above_nxt = log_p[0];
    end
    if (below_pending_r && last_group) begin
      below_nxt = log_p[GROUP_BINS-1];
    end
    if (first_group || max3_val_p > best_val_r) begin
      center_nxt        = log_p[index];
      below_pending_nxt = first_group && index == 3'd0;
      above_pending_nxt = !last_group && index == 3'(GROUP_BINS - 1);
      if (index != 3'd0) begin
        below_nxt = log_p[index-3'd1];
      end else begin
        below_nxt = prev_log_r;
      end
      if (index != 3'(GROUP_BINS - 1)) begin
        above_nxt = log_p[index+3'd1];
      end else begin
        above_nxt = first_log_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      below_pending_r <= 1'b0;
      above_pending_r <= 1'b0;
    end else if (i_valid) begin
      below_pending_r <= below_pending_nxt;
      above_pending_r <= above_pending_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      best_val_r <= best_val_nxt;
      best_bin_r <= best_bin_nxt;
      below_r    <= below_nxt;
      center_r   <= center_nxt;
      above_r    <= above_nxt;
      prev_log_r <= log_p[GROUP_BINS-1];
      if (i_group == 2'd0) begin
        first_log_r <= log_p[0];
      end
      if (i_group == 2'd3) begin
        peak_r[i_hyp].power  <= best_val_nxt;
        peak_r[i_hyp].bin    <= best_bin_nxt;
        peak_r[i_hyp].below  <= below_nxt;
        peak_r[i_hyp].center <= center_nxt;
        peak_r[i_hyp].above  <= above_nxt;
      end
    end
  end

  // ===========================================================================
  // Stage R: peaks of the cell
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (i_done) begin
      peaks_r <= peak_r;
    end
  end

  assign o_peaks = peaks_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // the groups of one hypothesis are issued back to back
  a_next_group_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   above_pending_r |-> i_valid && i_group != 2'd0);

  a_hyp_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) i_valid |-> i_hyp < 2'(HYPS));
`endif

endmodule
