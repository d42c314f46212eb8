// =============================================================================
// tdbs_ego_cos_rom.sv : cosine of a coarse sine, two read ports
// =============================================================================

module tdbs_ego_cos_rom #(
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned COS_W  = 15
) (
    input  logic              i_clk,
    input  logic              i_en_a,
    input  logic [ADDR_W-1:0] i_addr_a,
    output logic [ COS_W-1:0] o_cos_a,
    input  logic              i_en_b,
    input  logic [ADDR_W-1:0] i_addr_b,
    output logic [ COS_W-1:0] o_cos_b
);

  localparam int unsigned LUT_ADDR_W = 11;
  localparam int unsigned LUT_W = 15;

  // ===========================================================================
  // Tables
  // ===========================================================================
  logic [LUT_W-1:0] cos_a_c;
  logic [LUT_W-1:0] cos_b_c;

  tdbs_cos_lut u_cos_a (
      .i_sine(LUT_ADDR_W'(i_addr_a)),
      .o_cos (cos_a_c)
  );

  tdbs_cos_lut u_cos_b (
      .i_sine(LUT_ADDR_W'(i_addr_b)),
      .o_cos (cos_b_c)
  );

  // ===========================================================================
  // Registered reads
  // ===========================================================================
  logic [COS_W-1:0] cos_a_r;
  logic [COS_W-1:0] cos_b_r;

  always_ff @(posedge i_clk) begin
    if (i_en_a) begin
      cos_a_r <= COS_W'(cos_a_c);
    end
    if (i_en_b) begin
      cos_b_r <= COS_W'(cos_b_c);
    end
  end

  assign o_cos_a = cos_a_r;
  assign o_cos_b = cos_b_r;

endmodule
