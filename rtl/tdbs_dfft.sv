// =============================================================================
// tdbs_dfft.sv : Doppler window and two-lane SDF FFT
// =============================================================================

module tdbs_dfft
  import tdbs_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  ctx_t [NUM_CTX-1:0] i_ctx,
    input  logic               i_soft_reset,
    input  logic               i_flush,
    input  logic               i_tbl_wr_valid,
    input  tbl_wr_t            i_tbl_wr,
    input  logic               i_tbl_refresh_valid,
    input  logic               i_tbl_refresh_bank,
    output logic               o_tbl_refresh_busy,
    input  logic               i_col_valid,
    output logic               o_col_ready,
    input  col_smp_t           i_col,
    output logic               o_dop_valid,
    input  logic               i_dop_ready,
    output dop_smp_t           o_dop,
    output logic               o_sat_valid,
    output logic [TAG_W-1:0]   o_sat_tag,
    output logic [15:0]        o_sat_count,
    output logic               o_idle
);

  // placeholder body, replaced by the unit owner
  assign o_tbl_refresh_busy = '0;
  assign o_col_ready = '0;
  assign o_dop_valid = '0;
  assign o_dop = '0;
  assign o_sat_valid = '0;
  assign o_sat_tag = '0;
  assign o_sat_count = '0;
  assign o_idle = '0;

endmodule
