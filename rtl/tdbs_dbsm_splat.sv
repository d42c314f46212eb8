// =============================================================================
// tdbs_dbsm_splat.sv : pixel position, weights and linear contributions
// =============================================================================

module tdbs_dbsm_splat
  import tdbs_pkg::*;
  import tdbs_dbsm_pkg::*;
(
    input  logic    i_clk,
    input  logic    i_rst_n,
    input  logic    i_flush,
    input  logic    i_valid,
    input  mapped_t i_cell,
    output logic    o_valid,
    output splat_t  o_splat
);

  localparam int U_W = 28;
  localparam int J_W = U_W - 16;
  localparam int PROD_W = EXP_W + WEIGHT_W;
  localparam int SHIFT_W = 6;
  localparam int WIDE_W = PROD_W + 64;
  localparam int LAST_PIXEL = IMG_PIXELS - 1;

  // 300 * 2^16 - 2^15
  localparam logic signed [U_W-1:0] U_OFFSET = U_W'(19_628_032);


  logic        [      4:1] valid_r;

  // ===========================================================================
  // Stage 1: pixel coordinate in Q16 relative to pixel centres
  // ===========================================================================
  logic signed [  U_W-1:0] u_1;
  logic        [LOG_W-1:0] power_1;
  logic                    buffer_1;
  logic                    row_last_1;

  logic signed [  U_W-1:0] theta;

  always_comb begin
    theta = U_W'($signed(i_cell.azimuth));
  end

  // 1440 = 1024 + 256 + 128 + 32
  always_ff @(posedge i_clk) begin
    u_1        <= (theta <<< 10) + (theta <<< 8) + (theta <<< 7) + (theta <<< 5) + U_OFFSET;
    power_1    <= i_cell.power;
    buffer_1   <= i_cell.range_bin[0];
    row_last_1 <= i_cell.row_last;
  end

  // ===========================================================================
  // Stage 2: pixels, weights, mantissa
  // ===========================================================================
  logic                       hit0_2;
  logic                       hit1_2;
  logic        [   PIX_W-2:0] pixel0_2;
  logic        [   PIX_W-2:0] pixel1_2;
  logic        [WEIGHT_W-1:0] weight0_2;
  logic        [WEIGHT_W-1:0] weight1_2;
  logic        [   EXP_W-1:0] mant_2;
  logic        [ SHIFT_W-1:0] shift_2;
  logic                       buffer_2;
  logic                       row_last_2;

  logic signed [     J_W-1:0] j0;
  logic signed [     J_W-1:0] j1;
  logic        [         7:0] frac;

  always_comb begin
    j0   = u_1[U_W-1:16];
    j1   = j0 + J_W'(1);
    frac = u_1[15:8];
  end

  logic [EXP_W-1:0] exp_mant;

  tdbs_exp_lut u_exp (
      .i_frac(power_1[7:0]),
      .o_mant(exp_mant)
  );

  always_ff @(posedge i_clk) begin
    hit0_2     <= j0 >= 0 && j0 <= J_W'(LAST_PIXEL);
    hit1_2     <= j1 >= 0 && j1 <= J_W'(LAST_PIXEL);
    pixel0_2   <= j0[PIX_W-2:0];
    pixel1_2   <= j1[PIX_W-2:0];
    weight0_2  <= WEIGHT_W'(256) - WEIGHT_W'(frac);
    weight1_2  <= WEIGHT_W'(frac);
    mant_2     <= exp_mant;
    shift_2    <= SHIFT_W'(power_1[LOG_W-1:8]);
    buffer_2   <= buffer_1;
    row_last_2 <= row_last_1;
  end

  // ===========================================================================
  // Stage 3: weighted mantissas
  // ===========================================================================
  logic               hit0_3;
  logic               hit1_3;
  logic [  PIX_W-2:0] pixel0_3;
  logic [  PIX_W-2:0] pixel1_3;
  logic [ PROD_W-1:0] prod0_3;
  logic [ PROD_W-1:0] prod1_3;
  logic [SHIFT_W-1:0] shift_3;
  logic               buffer_3;
  logic               row_last_3;

  always_ff @(posedge i_clk) begin
    hit0_3     <= hit0_2;
    hit1_3     <= hit1_2;
    pixel0_3   <= pixel0_2;
    pixel1_3   <= pixel1_2;
    prod0_3    <= mant_2 * weight0_2;
    prod1_3    <= mant_2 * weight1_2;
    shift_3    <= shift_2;
    buffer_3   <= buffer_2;
    row_last_3 <= row_last_2;
  end

  // ===========================================================================
  // Stage 4: contributions ((mantissa * weight) << e) >> 16
  // ===========================================================================
  splat_t splat_4;

  logic [WIDE_W-1:0] wide0;
  logic [WIDE_W-1:0] wide1;

  always_comb begin
    wide0 = WIDE_W'(prod0_3) << shift_3;
    wide1 = WIDE_W'(prod1_3) << shift_3;
  end

  always_ff @(posedge i_clk) begin
    splat_4.buffer   <= buffer_3;
    splat_4.hit0     <= hit0_3;
    splat_4.pixel0   <= pixel0_3;
    splat_4.add0     <= wide0[16+:ACC_W];
    splat_4.hit1     <= hit1_3;
    splat_4.pixel1   <= pixel1_3;
    splat_4.add1     <= wide1[16+:ACC_W];
    splat_4.row_last <= row_last_3;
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
      valid_r <= {valid_r[3:1], i_valid};
    end
  end

  assign o_valid = valid_r[4];
  assign o_splat = splat_4;

  logic unused_cell;
  assign unused_cell = ^{u_1[7:0], wide0[WIDE_W-1:16+ACC_W], wide0[15:0],
                         wide1[WIDE_W-1:16+ACC_W], wide1[15:0], i_cell.range_bin[BIN_W-1:1], i_cell.dop, i_cell.conf, i_cell.alias_k,
                         i_cell.sine, i_cell.v_r, i_cell.mover, i_cell.unclassified, i_cell.dbs,
                         i_cell.listed, i_cell.reserved, i_cell.frame_last};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // POWER is the log2 of an NCI sum below 2^35
  a_power_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_cell.power < 16'(35 * 256));
`endif

endmodule
