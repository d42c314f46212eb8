// =============================================================================
// tdbs_cfar.sv : NCI, log2 power and OS/CA CFAR
// =============================================================================

module tdbs_cfar
  import tdbs_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  ctx_t [NUM_CTX-1:0] i_ctx,
    input  logic               i_soft_reset,
    input  logic               i_flush,
    input  logic               i_dop_valid,
    output logic               o_dop_ready,
    input  dop_smp_t           i_dop,
    output logic               o_dec_valid,
    input  logic               i_dec_ready,
    output cfar_dec_t          o_dec,
    output logic               o_stat_valid,
    output p1_stat_t           o_stat,
    output logic               o_idle
);

  // placeholder body, replaced by the unit owner
  assign o_dop_ready = '0;
  assign o_dec_valid = '0;
  assign o_dec = '0;
  assign o_stat_valid = '0;
  assign o_stat = '0;
  assign o_idle = '0;

endmodule
