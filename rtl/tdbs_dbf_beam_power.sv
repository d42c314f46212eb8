// =============================================================================
// tdbs_dbf_beam_power.sv : bin powers of one lane
// =============================================================================

module tdbs_dbf_beam_power
  import tdbs_pkg::*;
  import tdbs_dbf_pkg::*;
(
    input  logic                     i_clk,
    input  logic signed [BEAM_W-1:0] i_beam_re[GROUP_BINS],
    input  logic signed [BEAM_W-1:0] i_beam_im[GROUP_BINS],
    output logic        [ POW_W-1:0] o_power  [GROUP_BINS]
);

  localparam int SQ_W = 2 * BEAM_W - 1;
  localparam int MAG_W = BEAM_W - 1;

  // ===========================================================================
  // Square
  // ===========================================================================
  // x^2 = y^2 + s (2y + 1) with y the one's complement magnitude and s the
  // sign. Each cross product of y is added once, which halves the partial
  // products of a signed multiply.
  function automatic logic [SQ_W-1:0] square(input logic signed [BEAM_W-1:0] value);
    logic [MAG_W-1:0] mag;
    logic [ SQ_W-1:0] sum;
    mag = value[MAG_W-1:0] ^ {MAG_W{value[BEAM_W-1]}};
    sum = value[BEAM_W-1] ? SQ_W'({mag, 1'b1}) : '0;
    for (int i = 0; i < MAG_W; i++) begin
      sum = sum + ((SQ_W'({mag >> (i + 1), 2'b01}) << (2 * i)) & {SQ_W{mag[i]}});
    end
    return sum;
  endfunction

  // ===========================================================================
  // Stages L and M: squares, then their sum
  // ===========================================================================
  logic [ SQ_W-1:0] sq_re_l[GROUP_BINS];
  logic [ SQ_W-1:0] sq_im_l[GROUP_BINS];
  logic [POW_W-1:0] power_m[GROUP_BINS];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < GROUP_BINS; i++) begin
      sq_re_l[i] <= square(i_beam_re[i]);
      sq_im_l[i] <= square(i_beam_im[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < GROUP_BINS; i++) begin
      power_m[i] <= POW_W'(sq_re_l[i]) + POW_W'(sq_im_l[i]);
    end
  end

  assign o_power = power_m;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar i = 0; i < GROUP_BINS; i++) begin : g_check
    a_square_re :
    assert property (@(posedge i_clk) square(
        i_beam_re[i]
    ) == SQ_W'(i_beam_re[i]) * SQ_W'(i_beam_re[i]));

    a_square_im :
    assert property (@(posedge i_clk) square(
        i_beam_im[i]
    ) == SQ_W'(i_beam_im[i]) * SQ_W'(i_beam_im[i]));
  end
`endif

endmodule
