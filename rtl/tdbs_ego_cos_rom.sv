// =============================================================================
// tdbs_ego_cos_rom.sv : cosine of a coarse sine, two read ports
// =============================================================================

// The table is computed at elaboration from the real square root. int'() of a
// real rounds half away from zero, as COS_T requires.
module tdbs_ego_cos_rom #(
    parameter  int unsigned ADDR_W  = 11,
    parameter  int unsigned COS_W   = 15,
    localparam int unsigned ENTRIES = 1025
) (
    input  logic              i_clk,
    input  logic              i_en_a,
    input  logic [ADDR_W-1:0] i_addr_a,
    output logic [ COS_W-1:0] o_cos_a,
    input  logic              i_en_b,
    input  logic [ADDR_W-1:0] i_addr_b,
    output logic [ COS_W-1:0] o_cos_b
);

  typedef logic [COS_W-1:0] table_t[ENTRIES];

  function automatic table_t make_table();
    table_t result;
    real    ratio;
    int     value;
    for (int s = 0; s < ENTRIES; s++) begin
      ratio = real'(s) / 1024.0;
      value = int'(32768.0 * $sqrt(1.0 - ratio * ratio));
      if (value > 32767) begin
        value = 32767;
      end
      result[s] = COS_W'(value);
    end
    return result;
  endfunction

  localparam table_t TABLE = make_table();

  // ===========================================================================
  // Registered reads
  // ===========================================================================
  logic [COS_W-1:0] cos_a_r;
  logic [COS_W-1:0] cos_b_r;

  always_ff @(posedge i_clk) begin
    if (i_en_a) begin
      cos_a_r <= (i_addr_a < ADDR_W'(ENTRIES)) ? TABLE[i_addr_a] : '0;
    end
    if (i_en_b) begin
      cos_b_r <= (i_addr_b < ADDR_W'(ENTRIES)) ? TABLE[i_addr_b] : '0;
    end
  end

  assign o_cos_a = cos_a_r;
  assign o_cos_b = cos_b_r;

endmodule
