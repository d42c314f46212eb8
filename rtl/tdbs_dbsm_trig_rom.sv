// =============================================================================
// tdbs_dbsm_trig_rom.sv : coarse arcsine and cosine of a sine
// =============================================================================

module tdbs_dbsm_trig_rom
  import tdbs_dbsm_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_en,
    input  logic [TRIG_ADDR_W-1:0] i_addr,
    output logic [     ASIN_W-1:0] o_asin,
    output logic [      COS_W-1:0] o_cos
);

  localparam int LUT_W = 15;

  // ===========================================================================
  // Tables
  // ===========================================================================
  logic [LUT_W-1:0] asin_c;
  logic [LUT_W-1:0] cos_c;

  tdbs_dbsm_asin_lut u_asin (
      .i_sine(i_addr),
      .o_asin(asin_c)
  );

  tdbs_cos_lut u_cos (
      .i_sine(i_addr),
      .o_cos (cos_c)
  );

  // ===========================================================================
  // Registered read
  // ===========================================================================
  logic [ASIN_W-1:0] asin_r;
  logic [ COS_W-1:0] cos_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      asin_r <= ASIN_W'(asin_c);
      cos_r  <= COS_W'(cos_c);
    end
  end

  assign o_asin = asin_r;
  assign o_cos  = cos_r;

endmodule
