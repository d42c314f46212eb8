// =============================================================================
// tb_cordic_vector.sv : 16-stage vectoring CORDIC built from stages
// =============================================================================

module tb_cordic_vector #(
    parameter int unsigned IN_W = 16,
    parameter int unsigned GUARD = 3,
    parameter int unsigned WIDTH = IN_W + 3 + GUARD,
    parameter int unsigned ANGLE_W = 20,
    parameter int unsigned STAGES = 16,
    parameter int unsigned SIDE_W = 16
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_valid,
    input  logic signed [   IN_W-1:0] i_x,
    input  logic signed [   IN_W-1:0] i_y,
    input  logic        [ SIDE_W-1:0] i_side,
    output logic                      o_valid,
    output logic signed [  WIDTH-1:0] o_mag,
    output logic signed [ANGLE_W-1:0] o_angle,
    output logic        [ SIDE_W-1:0] o_side
);

  // Angles are binary: 2^(ANGLE_W-1) is pi
  localparam real PI = 3.14159265358979323846;
  localparam logic signed [ANGLE_W-1:0] QUARTER = ANGLE_W'(1 << (ANGLE_W - 2));

  logic                      valid[STAGES+1];
  logic signed [  WIDTH-1:0] x    [STAGES+1];
  logic signed [  WIDTH-1:0] y    [STAGES+1];
  logic signed [ANGLE_W-1:0] z    [STAGES+1];
  logic        [ SIDE_W-1:0] side [STAGES+1];

  logic signed [  WIDTH-1:0] x_in;
  logic signed [  WIDTH-1:0] y_in;

  // quadrant pre-rotation into x >= 0
  always_comb begin
    x_in    = WIDTH'(i_x) <<< GUARD;
    y_in    = WIDTH'(i_y) <<< GUARD;
    valid[0] = i_valid;
    side[0]  = i_side;
    if (!i_x[IN_W-1]) begin
      x[0] = x_in;
      y[0] = y_in;
      z[0] = '0;
    end else if (!i_y[IN_W-1]) begin
      x[0] = y_in;
      y[0] = -x_in;
      z[0] = QUARTER;
    end else begin
      x[0] = -y_in;
      y[0] = x_in;
      z[0] = -QUARTER;
    end
  end

  for (genvar i = 0; i < STAGES; i++) begin : g_stage
    localparam logic [ANGLE_W-1:0] ANGLE = ANGLE_W'($rtoi(
        $atan(2.0 ** (-i)) / PI * (2.0 ** (ANGLE_W - 1)) + 0.5
    ));

    tdbs_cordic_stage #(
        .WIDTH  (WIDTH),
        .ANGLE_W(ANGLE_W),
        .SHIFT  (i),
        .ANGLE  (ANGLE),
        .MODE   ("VECTOR"),
        .SIDE_W (SIDE_W)
    ) u_stage (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid[i]),
        .i_x    (x[i]),
        .i_y    (y[i]),
        .i_z    (z[i]),
        .i_side (side[i]),
        .o_valid(valid[i+1]),
        .o_x    (x[i+1]),
        .o_y    (y[i+1]),
        .o_z    (z[i+1]),
        .o_side (side[i+1])
    );
  end

  assign o_valid = valid[STAGES];
  assign o_mag   = x[STAGES];
  assign o_angle = z[STAGES];
  assign o_side  = side[STAGES];

endmodule
