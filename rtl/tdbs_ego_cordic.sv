// =============================================================================
// tdbs_ego_cordic.sv : iterative ego CORDIC, one iteration a cycle
// =============================================================================

module tdbs_ego_cordic #(
    parameter int CORDIC_W = 30,
    parameter int Z_W      = 24,
    parameter int ITERS    = 20
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_start,
    input  logic                       i_vector,
    input  logic signed [CORDIC_W-1:0] i_x,
    input  logic signed [CORDIC_W-1:0] i_y,
    input  logic signed [     Z_W-1:0] i_z,
    output logic                       o_busy,
    output logic                       o_done,
    output logic signed [CORDIC_W-1:0] o_x,
    output logic signed [CORDIC_W-1:0] o_y,
    output logic signed [     Z_W-1:0] o_z
);

  localparam int ITER_W = $clog2(ITERS);

  typedef logic [Z_W-1:0] atan_table_t[ITERS];

  function automatic atan_table_t make_atan_table();
    atan_table_t result;
    real         pi;

    // A real localparam would stop the unit being a black box under the top
    pi = 3.14159265358979323846;
    for (int i = 0; i < ITERS; i++) begin
      result[i] = Z_W'(int'(16777216.0 * $atan(2.0 ** (-real'(i))) / (2.0 * pi)));
    end
    return result;
  endfunction

  localparam atan_table_t ATAN = make_atan_table();

  logic signed [CORDIC_W-1:0] x_r;
  logic signed [CORDIC_W-1:0] y_r;
  logic signed [     Z_W-1:0] z_r;
  logic        [  ITER_W-1:0] iter_r;
  logic                       busy_r;
  logic                       vector_r;
  logic signed [CORDIC_W-1:0] x_shift;
  logic signed [CORDIC_W-1:0] y_shift;
  logic                       rotate_up;
  logic                       pre_flip;
  logic signed [     Z_W-1:0] pre_z;

  // ===========================================================================
  // Start
  // ===========================================================================
  always_comb begin
    x_shift   = x_r >>> iter_r;
    y_shift   = y_r >>> iter_r;
    rotate_up = vector_r ? y_r[CORDIC_W-1] : !z_r[Z_W-1];

    // rotation turns by 180 degrees outside [-90, 90); vectoring when x < 0
    if (i_vector) begin
      pre_flip = i_x[CORDIC_W-1];
      pre_z    = pre_flip ? Z_W'(1 << (Z_W - 1)) : '0;
    end else begin
      pre_flip = i_z[Z_W-1] != i_z[Z_W-2];
      pre_z    = pre_flip ? i_z + Z_W'(1 << (Z_W - 1)) : i_z;
    end
  end

  // ===========================================================================
  // Iterations
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (i_flush) begin
      busy_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
    end else if (busy_r && iter_r == ITER_W'(ITERS - 1)) begin
      busy_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      x_r      <= pre_flip ? -i_x : i_x;
      y_r      <= pre_flip ? -i_y : i_y;
      z_r      <= pre_z;
      iter_r   <= '0;
      vector_r <= i_vector;
    end else if (busy_r) begin
      if (rotate_up) begin
        x_r <= x_r - y_shift;
        y_r <= y_r + x_shift;
        z_r <= z_r - ATAN[iter_r];
      end else begin
        x_r <= x_r + y_shift;
        y_r <= y_r - x_shift;
        z_r <= z_r + ATAN[iter_r];
      end
      iter_r <= iter_r + 1'b1;
    end
  end

  assign o_busy = busy_r;
  assign o_done = busy_r && iter_r == ITER_W'(ITERS - 1);
  assign o_x    = x_r;
  assign o_y    = y_r;
  assign o_z    = z_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_start_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && !i_flush |-> !busy_r);
`endif

endmodule
