// =============================================================================
// tdbs_dbsm_classify.sv : DBS azimuth choice and cell classification
// =============================================================================

module tdbs_dbsm_classify
  import tdbs_pkg::*;
  import tdbs_dbsm_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_flush,
    input  frame_const_t           i_const,
    input  logic                   i_valid,
    input  logic signed  [Z_W-1:0] i_angle,
    input  asin_side_t             i_side,
    output logic                   o_valid,
    output mapped_t                o_cell
);

  localparam logic [ANG_W-1:0] QUARTER = ANG_W'(16384);

  logic        [      3:1] valid_r;

  // ===========================================================================
  // Stage 1: the two solutions
  // ===========================================================================
  asin_side_t              side_1;
  logic        [ANG_W-1:0] plus_1;
  logic        [ANG_W-1:0] minus_1;

  logic        [ANG_W-1:0] angle16;
  logic signed [  Z_W-1:0] angle_rounded;

  always_comb begin
    angle_rounded = (i_angle + Z_W'(128)) >>> 8;
    angle16 = angle_rounded[ANG_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    side_1  <= i_side;
    plus_1  <= i_const.heading + QUARTER - angle16;
    minus_1 <= i_const.heading - QUARTER + angle16;
  end

  // ===========================================================================
  // Stage 2: distances to the coarse angle
  // ===========================================================================
  asin_side_t             side_2;
  logic       [ANG_W-1:0] plus_2;
  logic       [ANG_W-1:0] minus_2;
  logic       [  ANG_W:0] dist_plus_2;
  logic       [  ANG_W:0] dist_minus_2;

  function automatic logic [ANG_W:0] angle_distance(input logic [ANG_W-1:0] a,
                                                    input logic [ANG_W-1:0] b);
    logic signed [ANG_W-1:0] delta;
    delta = $signed(a - b);
    return delta[ANG_W-1] ? (ANG_W + 1)'(-(ANG_W + 1)'(delta)) : (ANG_W + 1)'(delta);
  endfunction

  always_ff @(posedge i_clk) begin
    side_2       <= side_1;
    plus_2       <= plus_1;
    minus_2      <= minus_1;
    dist_plus_2  <= angle_distance(plus_1, side_1.coarse);
    dist_minus_2 <= angle_distance(minus_1, side_1.coarse);
  end

  // ===========================================================================
  // Stage 3: classification
  // ===========================================================================
  mapped_t           cell_3;

  logic              take_plus;
  logic    [ANG_W:0] distance;
  logic              angle_ok;
  logic              dbs;

  always_comb begin
    take_plus = dist_plus_2 <= dist_minus_2;
    distance  = take_plus ? dist_plus_2 : dist_minus_2;
    angle_ok  = ATOL_W'(distance) <= i_const.atol;
    dbs       = i_const.good && i_const.in_range && !side_2.mover && side_2.x_ok && angle_ok;
  end

  always_ff @(posedge i_clk) begin
    cell_3.range_bin    <= side_2.range_bin;
    cell_3.dop          <= side_2.dop;
    cell_3.power        <= side_2.power;
    cell_3.conf         <= side_2.conf;
    cell_3.alias_k      <= side_2.alias_k;
    cell_3.sine         <= side_2.sine;
    cell_3.azimuth      <= dbs ? (take_plus ? plus_2 : minus_2) : side_2.coarse;
    cell_3.v_r          <= side_2.v_r;
    cell_3.mover        <= side_2.mover;
    cell_3.unclassified <= !i_const.good;
    cell_3.dbs          <= dbs;
    cell_3.listed       <= side_2.det && (side_2.mover || !i_const.good);
    cell_3.reserved     <= side_2.det;
    cell_3.row_last     <= side_2.row_last;
    cell_3.frame_last   <= side_2.frame_last;
  end

  // ===========================================================================
  // Valid pipeline
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_flush) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[2:1], i_valid};
    end
  end

  assign o_valid = valid_r[3];

  logic unused;
  assign unused = ^{i_const.tag, i_const.log2_nd, i_const.n_tx, i_const.vel_span, i_const.vx10,
                    i_const.vy10, i_const.recip, i_const.vtol, i_const.xlim, i_const.band_angle,
                    i_const.band_half,
                    angle_rounded[Z_W-1:ANG_W]};
  assign o_cell = cell_3;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_mover_needs_good :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && o_cell.mover |-> !o_cell.unclassified);

  a_dbs_not_mover :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_cell.dbs |-> !o_cell.mover);
`endif

endmodule
