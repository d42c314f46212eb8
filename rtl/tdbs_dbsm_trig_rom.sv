// =============================================================================
// tdbs_dbsm_trig_rom.sv : coarse arcsine and cosine of a sine
// =============================================================================

// The tables are computed at elaboration from the real math functions, so no
// generated file is needed. int'() of a real rounds half away from zero.
module tdbs_dbsm_trig_rom
  import tdbs_dbsm_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_en,
    input  logic [TRIG_ADDR_W-1:0] i_addr,
    output logic [     ASIN_W-1:0] o_asin,
    output logic [      COS_W-1:0] o_cos
);

  localparam int ENTRIES = 1025;
  localparam real PI = 3.14159265358979323846;

  typedef logic [ASIN_W+COS_W-1:0] table_t[ENTRIES];

  // ===========================================================================
  // Table
  // ===========================================================================
  function automatic table_t make_table();
    table_t result;
    real    ratio;
    int     cos_value;
    for (int s = 0; s < ENTRIES; s++) begin
      ratio     = real'(s) / 1024.0;
      cos_value = int'(32768.0 * $sqrt(1.0 - ratio * ratio));
      if (cos_value > 32767) begin
        cos_value = 32767;
      end
      result[s] = {ASIN_W'(int'(32768.0 * $asin(ratio) / PI)), COS_W'(cos_value)};
    end
    return result;
  endfunction

  localparam table_t TABLE = make_table();

  // ===========================================================================
  // Registered read
  // ===========================================================================
  logic [ASIN_W+COS_W-1:0] entry_r;

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      entry_r <= TABLE[i_addr];
    end
  end

  assign {o_asin, o_cos} = entry_r;

endmodule
