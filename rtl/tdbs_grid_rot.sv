// =============================================================================
// tdbs_grid_rot.sv : range scaling, CORDIC rotation and gain removal
// =============================================================================

// One item a cycle, no stall. A cell item turns its range into rho and is
// rotated by phi + 256 * azimuth. A pose item carries its distance D in place
// of rho and is rotated by phi + 256 * heading.
module tdbs_grid_rot
  import tdbs_pkg::*;
#(
    parameter  int unsigned ROT_W  = 30,
    parameter  int unsigned DIST_W = 28,
    parameter  int unsigned SIDE_W = 18,
    localparam int unsigned ITERS  = 16
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic        [      23:0] i_phi,
    input  logic        [      15:0] i_range_bin,
    input  logic                     i_valid,
    input  logic                     i_pose,
    input  logic        [ BIN_W-1:0] i_range,
    input  logic        [      15:0] i_angle,
    input  logic        [DIST_W-1:0] i_dist,
    input  logic        [SIDE_W-1:0] i_side,
    output logic                     o_valid,
    output logic                     o_pose,
    output logic signed [ ROT_W-1:0] o_comp_x,
    output logic signed [ ROT_W-1:0] o_comp_y,
    output logic        [SIDE_W-1:0] o_side,
    output logic                     o_busy
);

  localparam int unsigned RANGE_PROD_W = BIN_W + 16;
  localparam int unsigned HALF_W = ROT_W / 2;
  localparam int unsigned PART_W = HALF_W + 19;
  localparam int unsigned SUM_W = ROT_W + 19;
  localparam int unsigned TAG_SIDE_W = SIDE_W + 1;

  // gain removal constant round(2^18 / K_16)
  localparam logic [17:0] GAIN_COMP = 18'd159188;

  // ATAN24[i], i = 0 to 15
  localparam logic [23:0] ATAN24[ITERS] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81
  };

  // ===========================================================================
  // Input register
  // ===========================================================================
  logic              in_valid_r;
  logic              in_pose_r;
  logic [ BIN_W-1:0] in_range_r;
  logic [      15:0] in_angle_r;
  logic [DIST_W-1:0] in_dist_r;
  logic [SIDE_W-1:0] in_side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      in_pose_r  <= i_pose;
      in_range_r <= i_range;
      in_angle_r <= i_angle;
      in_dist_r  <= i_dist;
      in_side_r  <= i_side;
    end
  end

  // ===========================================================================
  // Range product and angle sum
  // ===========================================================================
  logic                    prod_valid_r;
  logic                    prod_pose_r;
  logic [RANGE_PROD_W-1:0] prod_range_r;
  logic [            23:0] prod_angle_r;
  logic [      DIST_W-1:0] prod_dist_r;
  logic [      SIDE_W-1:0] prod_side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      prod_pose_r  <= in_pose_r;
      prod_range_r <= in_range_r * i_range_bin;
      prod_angle_r <= i_phi + {in_angle_r, 8'd0};
      prod_dist_r  <= in_dist_r;
      prod_side_r  <= in_side_r;
    end
  end

  // ===========================================================================
  // rho = rnd_8(5 * r * RANGE_BIN)
  // ===========================================================================
  logic                           rho_valid_r;
  logic signed [       ROT_W-1:0] rho_r;
  logic signed [       ROT_W-1:0] rho_nxt;
  logic        [            23:0] rho_angle_r;
  logic        [        SIDE_W:0] rho_side_r;
  logic        [RANGE_PROD_W+2:0] rho_sum;

  always_comb begin
    rho_sum = ({3'd0, prod_range_r} << 2) + {3'd0, prod_range_r} + (RANGE_PROD_W + 3)'(128);
    if (prod_pose_r) begin
      rho_nxt = ROT_W'(prod_dist_r);
    end else begin
      rho_nxt = ROT_W'(rho_sum >> 8);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rho_valid_r <= 1'b0;
    end else begin
      rho_valid_r <= prod_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prod_valid_r) begin
      rho_r       <= rho_nxt;
      rho_angle_r <= prod_angle_r;
      rho_side_r  <= {prod_pose_r, prod_side_r};
    end
  end

  // ===========================================================================
  // Quadrant fold
  // ===========================================================================
  // Outside [-90, 90) degrees the vector is negated and the angle moved by a
  // half turn, so the iterations only have to cover a quarter turn each way.
  logic                    fold_valid_r;
  logic signed [ROT_W-1:0] fold_x_r;
  logic signed [     23:0] fold_z_r;
  logic        [ SIDE_W:0] fold_side_r;
  logic                    fold;

  assign fold = rho_angle_r[23] ^ rho_angle_r[22];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fold_valid_r <= 1'b0;
    end else begin
      fold_valid_r <= rho_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rho_valid_r) begin
      fold_x_r    <= fold ? -rho_r : rho_r;
      fold_z_r    <= {rho_angle_r[23] ^ fold, rho_angle_r[22:0]};
      fold_side_r <= rho_side_r;
    end
  end

  // ===========================================================================
  // Iterations
  // ===========================================================================
  logic                         stage_valid[ITERS+1];
  logic signed [     ROT_W-1:0] stage_x    [ITERS+1];
  logic signed [     ROT_W-1:0] stage_y    [ITERS+1];
  logic signed [          23:0] stage_z    [ITERS+1];
  logic        [TAG_SIDE_W-1:0] stage_side [ITERS+1];
  logic        [       ITERS:0] stage_busy;

  assign stage_valid[0] = fold_valid_r;
  assign stage_x[0]     = fold_x_r;
  assign stage_y[0]     = '0;
  assign stage_z[0]     = fold_z_r;
  assign stage_side[0]  = fold_side_r;

  for (genvar i = 0; i < ITERS; i++) begin : g_iter
    tdbs_cordic_stage #(
        .WIDTH  (ROT_W),
        .ANGLE_W(24),
        .SHIFT  (i),
        .ANGLE  (ATAN24[i]),
        .MODE   ("ROTATE"),
        .SIDE_W (TAG_SIDE_W)
    ) u_stage (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(stage_valid[i]),
        .i_x    (stage_x[i]),
        .i_y    (stage_y[i]),
        .i_z    (stage_z[i]),
        .i_side (stage_side[i]),
        .o_valid(stage_valid[i+1]),
        .o_x    (stage_x[i+1]),
        .o_y    (stage_y[i+1]),
        .o_z    (stage_z[i+1]),
        .o_side (stage_side[i+1])
    );
  end

  for (genvar i = 0; i <= ITERS; i++) begin : g_busy
    assign stage_busy[i] = stage_valid[i];
  end

  // ===========================================================================
  // Gain removal products
  // ===========================================================================
  // Each coordinate is split into a signed upper and an unsigned lower half,
  // so every product is at most 15 x 18 bits.
  logic                         part_valid_r;
  logic signed [    PART_W-1:0] part_x_hi_r;
  logic signed [    PART_W-1:0] part_x_lo_r;
  logic signed [    PART_W-1:0] part_y_hi_r;
  logic signed [    PART_W-1:0] part_y_lo_r;
  logic        [TAG_SIDE_W-1:0] part_side_r;
  logic signed [    HALF_W-1:0] x_hi;
  logic signed [      HALF_W:0] x_lo;
  logic signed [    HALF_W-1:0] y_hi;
  logic signed [      HALF_W:0] y_lo;
  logic signed [          18:0] gain;
  logic signed [          23:0] unused_z;

  assign x_hi     = stage_x[ITERS][ROT_W-1:ROT_W-HALF_W];
  assign x_lo     = {1'b0, stage_x[ITERS][ROT_W-HALF_W-1:0]};
  assign y_hi     = stage_y[ITERS][ROT_W-1:ROT_W-HALF_W];
  assign y_lo     = {1'b0, stage_y[ITERS][ROT_W-HALF_W-1:0]};
  assign gain     = {1'b0, GAIN_COMP};
  assign unused_z = stage_z[ITERS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_valid_r <= 1'b0;
    end else begin
      part_valid_r <= stage_valid[ITERS];
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid[ITERS]) begin
      part_x_hi_r <= PART_W'(x_hi * gain);
      part_x_lo_r <= PART_W'(x_lo * gain);
      part_y_hi_r <= PART_W'(y_hi * gain);
      part_y_lo_r <= PART_W'(y_lo * gain);
      part_side_r <= stage_side[ITERS];
    end
  end

  // ===========================================================================
  // comp_18 = rnd_18(v * 159188)
  // ===========================================================================
  localparam int unsigned LO_SHIFT = ROT_W - HALF_W;

  logic                         comp_valid_r;
  logic signed [     ROT_W-1:0] comp_x_r;
  logic signed [     ROT_W-1:0] comp_y_r;
  logic        [TAG_SIDE_W-1:0] comp_side_r;
  logic signed [     SUM_W-1:0] sum_x;
  logic signed [     SUM_W-1:0] sum_y;

  always_comb begin
    sum_x = (SUM_W'(part_x_hi_r) <<< LO_SHIFT) + SUM_W'(part_x_lo_r) + SUM_W'(1 << 17);
    sum_y = (SUM_W'(part_y_hi_r) <<< LO_SHIFT) + SUM_W'(part_y_lo_r) + SUM_W'(1 << 17);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      comp_valid_r <= 1'b0;
    end else begin
      comp_valid_r <= part_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (part_valid_r) begin
      comp_x_r    <= ROT_W'(sum_x >>> 18);
      comp_y_r    <= ROT_W'(sum_y >>> 18);
      comp_side_r <= part_side_r;
    end
  end

  assign o_valid = comp_valid_r;
  assign o_pose = comp_side_r[SIDE_W];
  assign o_comp_x = comp_x_r;
  assign o_comp_y = comp_y_r;
  assign o_side = comp_side_r[SIDE_W-1:0];
  assign o_busy   = in_valid_r || prod_valid_r || rho_valid_r || (|stage_busy) || part_valid_r
      || comp_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // A pose distance below 2^(ROT_W - 3) keeps the gain of 1.65 and the sign
  // inside the iteration registers.
  a_dist_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   prod_valid_r && prod_pose_r |-> prod_dist_r < DIST_W'(1 << (ROT_W - 3)));

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##(ITERS+6) o_valid);
`endif

endmodule
