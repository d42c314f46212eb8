// =============================================================================
// tdbs_ego_lane.sv : residual test and refit products of one entry
// =============================================================================

module tdbs_ego_lane
  import tdbs_ego_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_flush,
    input  logic                        i_valid,
    input  fit_entry_t                  i_entry,
    input  logic signed [      U_W-1:0] i_ux,
    input  logic signed [      U_W-1:0] i_uy,
    input  logic        [    TAU_W-1:0] i_tau,
    output logic                        o_valid,
    output logic                        o_inlier,
    output logic        [  2*COS_W-1:0] o_cc,
    output logic        [  2*SIG_W-1:0] o_ss,
    output logic signed [COS_W+SIG_W:0] o_cs,
    output logic signed [  W_W+COS_W:0] o_wc,
    output logic signed [W_W+SIG_W-1:0] o_ws
);

  localparam int PX_W = U_W + COS_W + 1;
  localparam int PY_W = U_W + SIG_W;
  localparam int R_W = 34;
  localparam int CS_W = COS_W + SIG_W + 1;
  localparam int WC_W = W_W + COS_W + 1;
  localparam int WS_W = W_W + SIG_W;

  logic [5:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[4:1], i_valid};
    end
  end

  // ===========================================================================
  // Stage 1: operands
  // ===========================================================================
  fit_entry_t entry_1;

  always_ff @(posedge i_clk) begin
    entry_1 <= i_entry;
  end

  // ===========================================================================
  // Stage 2: products
  // ===========================================================================
  logic signed [   PX_W-1:0] px_2;
  logic signed [   PY_W-1:0] py_2;
  logic signed [    W_W-1:0] w_2;
  logic        [2*COS_W-1:0] cc_2;
  logic        [2*SIG_W-1:0] ss_2;
  logic signed [   CS_W-1:0] cs_2;
  logic signed [   WC_W-1:0] wc_2;
  logic signed [   WS_W-1:0] ws_2;
  logic signed [    COS_W:0] c_signed;
  logic signed [2*SIG_W-1:0] s_square;

  assign c_signed = $signed({1'b0, entry_1.c});
  assign s_square = entry_1.s * entry_1.s;

  always_ff @(posedge i_clk) begin
    px_2 <= i_ux * c_signed;
    py_2 <= i_uy * entry_1.s;
    w_2  <= entry_1.w;
    cc_2 <= entry_1.c * entry_1.c;
    ss_2 <= s_square;
    cs_2 <= c_signed * entry_1.s;
    wc_2 <= entry_1.w * c_signed;
    ws_2 <= entry_1.w * entry_1.s;
  end

  // ===========================================================================
  // Stage 3: residual
  // ===========================================================================
  logic signed [    R_W-1:0] res_3;
  logic        [2*COS_W-1:0] cc_3;
  logic        [2*SIG_W-1:0] ss_3;
  logic signed [   CS_W-1:0] cs_3;
  logic signed [   WC_W-1:0] wc_3;
  logic signed [   WS_W-1:0] ws_3;

  always_ff @(posedge i_clk) begin
    res_3 <= (R_W'(w_2) <<< 15) + R_W'(px_2) + (R_W'(py_2) <<< 5);
    cc_3  <= cc_2;
    ss_3  <= ss_2;
    cs_3  <= cs_2;
    wc_3  <= wc_2;
    ws_3  <= ws_2;
  end

  // ===========================================================================
  // Stage 4: tolerance test
  // ===========================================================================
  logic                      inlier_4;
  logic        [2*COS_W-1:0] cc_4;
  logic        [2*SIG_W-1:0] ss_4;
  logic signed [   CS_W-1:0] cs_4;
  logic signed [   WC_W-1:0] wc_4;
  logic signed [   WS_W-1:0] ws_4;
  logic signed [    R_W-1:0] limit;

  assign limit = R_W'({1'b0, i_tau, 15'b0});

  always_ff @(posedge i_clk) begin
    inlier_4 <= res_3 <= limit && res_3 >= -limit;
    cc_4     <= cc_3;
    ss_4     <= ss_3;
    cs_4     <= cs_3;
    wc_4     <= wc_3;
    ws_4     <= ws_3;
  end

  // ===========================================================================
  // Stage 5: products of inliers only
  // ===========================================================================
  logic                      inlier_5;
  logic        [2*COS_W-1:0] cc_5;
  logic        [2*SIG_W-1:0] ss_5;
  logic signed [   CS_W-1:0] cs_5;
  logic signed [   WC_W-1:0] wc_5;
  logic signed [   WS_W-1:0] ws_5;
  logic                      take;

  assign take = valid_r[4] && inlier_4;

  // the inlier flag is cleared with the valid chain so that no count follows a flush
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      inlier_5 <= 1'b0;
    end else begin
      inlier_5 <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    cc_5 <= take ? cc_4 : '0;
    ss_5 <= take ? ss_4 : '0;
    cs_5 <= take ? cs_4 : '0;
    wc_5 <= take ? wc_4 : '0;
    ws_5 <= take ? ws_4 : '0;
  end

  assign o_valid  = valid_r[5];
  assign o_inlier = inlier_5;
  assign o_cc     = cc_5;
  assign o_ss     = ss_5;
  assign o_cs     = cs_5;
  assign o_wc     = wc_5;
  assign o_ws     = ws_5;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_inlier_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inlier |-> o_valid);
`endif

endmodule
