// =============================================================================
// tdbs_dbsm_asin.sv : pipelined double-rotation CORDIC arcsine
// =============================================================================

module tdbs_dbsm_asin
  import tdbs_dbsm_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_flush,
    input  logic                     i_valid,
    input  logic signed [  XC_W-1:0] i_xc,
    input  logic        [SIDE_W-1:0] i_side,
    output logic                     o_valid,
    output logic signed [   Z_W-1:0] o_angle,
    output logic        [SIDE_W-1:0] o_side
);

  localparam int W = ASIN_REG_W;

  logic                     valid[ASIN_ITERS+1];
  logic signed [     W-1:0] x    [ASIN_ITERS+1];
  logic signed [     W-1:0] y    [ASIN_ITERS+1];
  logic signed [     W-1:0] t    [ASIN_ITERS+1];
  logic signed [     W-1:0] e    [ASIN_ITERS+1];
  logic signed [   Z_W-1:0] z    [ASIN_ITERS+1];
  logic        [SIDE_W-1:0] side [ASIN_ITERS+1];

  // ===========================================================================
  // Start values
  // ===========================================================================
  assign valid[0] = i_valid;
  assign x[0]     = W'(1 << 24);
  assign y[0]     = '0;
  assign t[0]     = W'(i_xc) <<< 2;
  assign e[0]     = -(W'(i_xc) <<< 2);
  assign z[0]     = '0;
  assign side[0]  = i_side;

  // ===========================================================================
  // Iterations 1 to 22
  // ===========================================================================
  for (genvar i = 1; i <= ASIN_ITERS; i++) begin : g_stage
    tdbs_dbsm_asin_stage #(
        .ITER  (i),
        .SIDE_W(SIDE_W)
    ) u_stage (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(i_flush),
        .i_valid(valid[i-1]),
        .i_x    (x[i-1]),
        .i_y    (y[i-1]),
        .i_t    (t[i-1]),
        .i_e    (e[i-1]),
        .i_z    (z[i-1]),
        .i_side (side[i-1]),
        .o_valid(valid[i]),
        .o_x    (x[i]),
        .o_y    (y[i]),
        .o_t    (t[i]),
        .o_e    (e[i]),
        .o_z    (z[i]),
        .o_side (side[i])
    );
  end

  assign o_valid = valid[ASIN_ITERS];
  assign o_angle = z[ASIN_ITERS];
  assign o_side  = side[ASIN_ITERS];

  logic unused_final;
  assign unused_final = ^{x[ASIN_ITERS], y[ASIN_ITERS], t[ASIN_ITERS], e[ASIN_ITERS]};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_input_clamped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> i_xc <= XC_W'(1 << 22) && i_xc >= -XC_W'(1 << 22));
`endif

endmodule
