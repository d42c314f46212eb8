// =============================================================================
// tdbs_cordic_stage.sv : one registered CORDIC iteration
// =============================================================================

// MODE "ROTATE" steers by the sign of the residual angle, MODE "VECTOR" by
// the sign of y. In vectoring mode z accumulates atan2(y, x) of the input.
module tdbs_cordic_stage #(
    parameter int unsigned WIDTH = 24,
    parameter int unsigned ANGLE_W = 24,
    parameter int unsigned SHIFT = 0,
    parameter logic [ANGLE_W-1:0] ANGLE = '0,
    parameter string MODE = "ROTATE",
    parameter int unsigned SIDE_W = 1
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [  WIDTH-1:0] i_x,
    input  logic signed [  WIDTH-1:0] i_y,
    input  logic signed [ANGLE_W-1:0] i_z,
    input  logic        [ SIDE_W-1:0] i_side,
    output logic                      o_valid,
    output logic signed [  WIDTH-1:0] o_x,
    output logic signed [  WIDTH-1:0] o_y,
    output logic signed [ANGLE_W-1:0] o_z,
    output logic        [ SIDE_W-1:0] o_side
);

  localparam bit VECTOR = MODE == "VECTOR";

  // ===========================================================================
  // Iteration
  // ===========================================================================
  logic                      rotate_up;
  logic signed [  WIDTH-1:0] x_shift;
  logic signed [  WIDTH-1:0] y_shift;
  logic signed [  WIDTH-1:0] x_nxt;
  logic signed [  WIDTH-1:0] y_nxt;
  logic signed [ANGLE_W-1:0] z_nxt;

  always_comb begin
    rotate_up = VECTOR ? i_y[WIDTH-1] : !i_z[ANGLE_W-1];
    x_shift   = i_x >>> SHIFT;
    y_shift   = i_y >>> SHIFT;

    if (rotate_up) begin
      x_nxt = i_x - y_shift;
      y_nxt = i_y + x_shift;
      z_nxt = i_z - $signed(ANGLE);
    end else begin
      x_nxt = i_x + y_shift;
      y_nxt = i_y - x_shift;
      z_nxt = i_z + $signed(ANGLE);
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  logic                      valid_r;
  logic signed [  WIDTH-1:0] x_r;
  logic signed [  WIDTH-1:0] y_r;
  logic signed [ANGLE_W-1:0] z_r;
  logic        [ SIDE_W-1:0] side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      x_r    <= x_nxt;
      y_r    <= y_nxt;
      z_r    <= z_nxt;
      side_r <= i_side;
    end
  end

  assign o_valid = valid_r;
  assign o_x     = x_r;
  assign o_y     = y_r;
  assign o_z     = z_r;
  assign o_side  = side_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if (SHIFT >= WIDTH) begin : g_bad_shift
    $error("tdbs_cordic_stage: SHIFT must be below WIDTH");
  end
  if (MODE != "ROTATE" && MODE != "VECTOR") begin : g_bad_mode
    $error("tdbs_cordic_stage: MODE must be ROTATE or VECTOR");
  end

  a_valid_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> o_valid);

  a_no_extra_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_valid |=> !o_valid);
`endif

endmodule
