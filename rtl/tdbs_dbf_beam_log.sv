// =============================================================================
// tdbs_dbf_beam_log.sv : log2 bin powers of one lane
// =============================================================================

module tdbs_dbf_beam_log
  import tdbs_pkg::*;
  import tdbs_dbf_pkg::*;
(
    input  logic             i_clk,
    input  logic [POW_W-1:0] i_power[GROUP_BINS],
    output logic [LOG_W-1:0] o_log  [GROUP_BINS]
);

  // ===========================================================================
  // Stage N: leading one
  // ===========================================================================
  logic [LEAD_W-1:0] lead_m [GROUP_BINS];
  logic [ POW_W-1:0] power_n[GROUP_BINS];
  logic [LEAD_W-1:0] lead_n [GROUP_BINS];

  always_comb begin
    for (int i = 0; i < GROUP_BINS; i++) begin
      lead_m[i] = '0;
      for (int bit_index = 0; bit_index < POW_W; bit_index++) begin
        if (i_power[i][bit_index]) begin
          lead_m[i] = LEAD_W'(bit_index);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lead_n  <= lead_m;
    power_n <= i_power;
  end

  // ===========================================================================
  // Stage O: log2q
  // ===========================================================================
  logic [      7:0] mant_o[GROUP_BINS];
  logic [      7:0] frac_o[GROUP_BINS];
  logic [LOG_W-1:0] log_o [GROUP_BINS];

  for (genvar i = 0; i < GROUP_BINS; i++) begin : g_log
    assign mant_o[i] = 8'((power_n[i] << (LEAD_W'(POW_W - 1) - lead_n[i])) >> (POW_W - 9));

    tdbs_log_lut u_lut (
        .i_mant(mant_o[i]),
        .o_frac(frac_o[i])
    );
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < GROUP_BINS; i++) begin
      log_o[i] <= (power_n[i] == '0) ? '0 : {2'b00, lead_n[i], frac_o[i]};
    end
  end

  assign o_log = log_o;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  for (genvar i = 0; i < GROUP_BINS; i++) begin : g_check
    a_lead_is_top_one :
    assert property (@(posedge i_clk) i_power[i] != '0 |-> (i_power[i] >> lead_m[i]) == POW_W'(1));
  end
`endif

endmodule
