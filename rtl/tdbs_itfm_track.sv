// =============================================================================
// tdbs_itfm_track.sv : per-RX median tracker and burst flag
// =============================================================================

module tdbs_itfm_track #(
    parameter  int unsigned MAG_W    = 16,
    parameter  int unsigned FACTOR_W = 8,
    parameter  int unsigned COUNT_W  = 10,
    parameter  int unsigned LIMIT_W  = 14,
    localparam int unsigned MED_W    = MAG_W + 4
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_enable,
    input  logic [FACTOR_W-1:0] i_factor,
    input  logic [ LIMIT_W-1:0] i_limit,
    input  logic                i_sample,
    input  logic [   MAG_W-1:0] i_mag,
    input  logic                i_chirp_end,
    input  logic                i_frame_end,
    output logic                o_flag,
    output logic                o_whole
);

  localparam logic [MED_W-1:0] MED_MAX = '1;
  localparam int unsigned PROD_W = MED_W + FACTOR_W;
  localparam int unsigned LEVEL_W = MAG_W + 8;
  localparam int unsigned WARM = 2;

  logic [  MED_W-1:0] median_r;
  logic [  MED_W-1:0] median_nxt;
  logic [  MED_W-1:0] lag_r;
  logic [ PROD_W-1:0] thresh_r;
  logic [        1:0] warm_r;
  logic [        1:0] warm_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  logic [  MED_W-1:0] mag_q4;
  logic [  MED_W-1:0] step;
  logic [    MED_W:0] median_up;
  logic [  MED_W-1:0] median_down;
  logic [LEVEL_W-1:0] level;
  logic               gated;
  logic               restart;

  // ===========================================================================
  // Flag and step
  // ===========================================================================
  // The threshold product is two samples old, so the multiply sits outside
  // the one-cycle tracker loop.
  always_comb begin
    mag_q4      = {i_mag, 4'b0};
    level       = {i_mag, 8'b0};
    step        = (median_r >> 4) + 1'b1;
    median_up   = {1'b0, median_r} + {1'b0, step};
    median_down = median_r - step;

    // samples above half the threshold leave the estimate alone
    gated       = warm_r == 2'(WARM) && PROD_W'({level, 1'b0}) > thresh_r;
    o_flag      = i_enable && warm_r == 2'(WARM) && PROD_W'(level) > thresh_r;
    o_whole     = i_enable && LIMIT_W'({count_r, 4'b0}) > i_limit;
    restart     = i_frame_end || (i_chirp_end && o_whole);

    median_nxt  = median_r;
    warm_nxt    = warm_r;
    count_nxt   = count_r;
    if (i_sample) begin
      if (!gated) begin
        if (mag_q4 > median_r) begin
          median_nxt = median_up[MED_W] ? MED_MAX : median_up[MED_W-1:0];
        end else if (mag_q4 < median_r) begin
          median_nxt = median_down;
        end
      end
      if (warm_r != 2'(WARM)) begin
        warm_nxt = warm_r + 1'b1;
      end
      count_nxt = count_r + COUNT_W'(o_flag);
    end
    if (i_chirp_end || i_frame_end) begin
      count_nxt = '0;
    end
    if (restart) begin
      median_nxt = MED_MAX;
      warm_nxt   = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      median_r <= MED_MAX;
      warm_r   <= '0;
      count_r  <= '0;
    end else begin
      median_r <= median_nxt;
      warm_r   <= warm_nxt;
      count_r  <= count_nxt;
    end
  end

  // ===========================================================================
  // Threshold product
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (i_sample) begin
      lag_r    <= median_r;
      thresh_r <= lag_r * i_factor;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_sample, i_chirp_end, i_frame_end}
  ));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(512));

  a_warm_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) warm_r <= 2'(WARM));
`endif

endmodule
