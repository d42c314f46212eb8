// =============================================================================
// tdbs_rfft.sv : range window and radix-2^2 SDF FFT
// =============================================================================

module tdbs_rfft
  import tdbs_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  ctx_t [NUM_CTX-1:0] i_ctx,
    input  logic               i_soft_reset,
    input  logic               i_tbl_wr_valid,
    input  tbl_wr_t            i_tbl_wr,
    input  logic               i_tbl_refresh_valid,
    input  logic               i_tbl_refresh_bank,
    output logic               o_tbl_refresh_busy,
    input  logic               i_smp_valid,
    output logic               o_smp_ready,
    input  smp_t               i_smp,
    output logic               o_bin_valid,
    input  logic               i_bin_ready,
    output rbin_t              o_bin,
    output logic               o_sat_valid,
    output logic [TAG_W-1:0]   o_sat_tag,
    output logic [15:0]        o_sat_count
);

  // placeholder body, replaced by the unit owner
  assign o_tbl_refresh_busy = '0;
  assign o_smp_ready = '0;
  assign o_bin_valid = '0;
  assign o_bin = '0;
  assign o_sat_valid = '0;
  assign o_sat_tag = '0;
  assign o_sat_count = '0;

endmodule
