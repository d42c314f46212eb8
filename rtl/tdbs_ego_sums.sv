// =============================================================================
// tdbs_ego_sums.sv : inlier test of two entries a cycle, refit sums
// =============================================================================

module tdbs_ego_sums
  import tdbs_ego_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_flush,
    input  logic                    i_clear,
    input  logic        [      1:0] i_valid,
    input  fit_entry_t              i_entry[2],
    input  logic signed [  U_W-1:0] i_ux,
    input  logic signed [  U_W-1:0] i_uy,
    input  logic        [TAU_W-1:0] i_tau,
    output fit_sums_t               o_sums
);

  // ===========================================================================
  // Residual lanes
  // ===========================================================================
  logic                        lane_valid [2];
  logic                        lane_inlier[2];
  logic        [  2*COS_W-1:0] lane_cc    [2];
  logic        [  2*SIG_W-1:0] lane_ss    [2];
  logic signed [COS_W+SIG_W:0] lane_cs    [2];
  logic signed [  W_W+COS_W:0] lane_wc    [2];
  logic signed [W_W+SIG_W-1:0] lane_ws    [2];

  for (genvar l = 0; l < 2; l++) begin : g_lane
    tdbs_ego_lane u_lane (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_flush (i_flush),
        .i_valid (i_valid[l]),
        .i_entry (i_entry[l]),
        .i_ux    (i_ux),
        .i_uy    (i_uy),
        .i_tau   (i_tau),
        .o_valid (lane_valid[l]),
        .o_inlier(lane_inlier[l]),
        .o_cc    (lane_cc[l]),
        .o_ss    (lane_ss[l]),
        .o_cs    (lane_cs[l]),
        .o_wc    (lane_wc[l]),
        .o_ws    (lane_ws[l])
    );
  end

  // ===========================================================================
  // Counts and sums
  // ===========================================================================
  logic        [            1:0] pair_count_r;
  logic        [      2*COS_W:0] pair_cc_r;
  logic        [      2*SIG_W:0] pair_ss_r;
  logic signed [COS_W+SIG_W+1:0] pair_cs_r;
  logic signed [  W_W+COS_W+1:0] pair_wc_r;
  logic signed [    W_W+SIG_W:0] pair_ws_r;
  fit_sums_t                     sums_r;

  always_ff @(posedge i_clk) begin
    pair_count_r <= 2'(lane_inlier[0]) + 2'(lane_inlier[1]);
    pair_cc_r    <= (2 * COS_W + 1)'(lane_cc[0]) + (2 * COS_W + 1)'(lane_cc[1]);
    pair_ss_r    <= (2 * SIG_W + 1)'(lane_ss[0]) + (2 * SIG_W + 1)'(lane_ss[1]);
    pair_cs_r    <= (COS_W + SIG_W + 2)'(lane_cs[0]) + (COS_W + SIG_W + 2)'(lane_cs[1]);
    pair_wc_r    <= (W_W + COS_W + 2)'(lane_wc[0]) + (W_W + COS_W + 2)'(lane_wc[1]);
    pair_ws_r    <= (W_W + SIG_W + 1)'(lane_ws[0]) + (W_W + SIG_W + 1)'(lane_ws[1]);

    if (i_clear) begin
      sums_r <= '0;
    end else begin
      sums_r.count <= sums_r.count + CNT_W'(pair_count_r);
      sums_r.cc    <= sums_r.cc + SCC_W'(pair_cc_r);
      sums_r.ss    <= sums_r.ss + SSS_W'(pair_ss_r);
      sums_r.cs    <= sums_r.cs + SCS_W'(pair_cs_r);
      sums_r.wc    <= sums_r.wc + SWC_W'(pair_wc_r);
      sums_r.ws    <= sums_r.ws + SWS_W'(pair_ws_r);
    end
  end

  assign o_sums = sums_r;

  logic unused;
  assign unused = ^{lane_valid[0], lane_valid[1]};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [    1:0] valid_bits;
  logic [    1:0] inlier_bits;
  logic [CNT_W:0] count_next;
  logic [SCC_W:0] cc_next;
  logic [SSS_W:0] ss_next;

  assign valid_bits  = {lane_valid[1], lane_valid[0]};
  assign inlier_bits = {lane_inlier[1], lane_inlier[0]};
  assign count_next  = (CNT_W + 1)'(sums_r.count) + (CNT_W + 1)'(pair_count_r);
  assign cc_next     = (SCC_W + 1)'(sums_r.cc) + (SCC_W + 1)'(pair_cc_r);
  assign ss_next     = (SSS_W + 1)'(sums_r.ss) + (SSS_W + 1)'(pair_ss_r);

  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid[1] |-> i_valid[0]);

  a_inlier_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (inlier_bits & ~valid_bits) == '0);

  a_flush_empties :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_flush |=> valid_bits == '0 && inlier_bits == '0);

  a_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |=> o_sums == '0);

  // Lanes are valid only after a clear, so the sums are known here
  a_sums_no_wrap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      valid_bits[0]
  ) && !i_clear |-> !count_next[CNT_W] && !cc_next[SCC_W] && !ss_next[SSS_W]);
`endif

endmodule
