// =============================================================================
// tdbs_itfm.sv : chirp store and interference mitigation
// =============================================================================

module tdbs_itfm
  import tdbs_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  ctx_t [NUM_CTX-1:0] i_ctx,
    input  logic               i_soft_reset,
    input  logic               i_beat_valid,
    output logic               o_beat_ready,
    input  ing_beat_t          i_beat,
    output logic               o_smp_valid,
    input  logic               i_smp_ready,
    output smp_t               o_smp
);

  // placeholder body, replaced by the unit owner
  assign o_beat_ready = '0;
  assign o_smp_valid = '0;
  assign o_smp = '0;

endmodule
