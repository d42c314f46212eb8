// =============================================================================
// tb_dbsm_asin.sv : harness around the double-rotation arcsine
// =============================================================================

module tb_dbsm_asin (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_valid,
    input  logic [23:0] i_xc,
    input  logic [15:0] i_tag,
    output logic        o_valid,
    output logic [23:0] o_angle,
    output logic [15:0] o_tag
);

  tdbs_dbsm_asin #(
      .SIDE_W(16)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(1'b0),
      .i_valid(i_valid),
      .i_xc   ($signed(i_xc)),
      .i_side (i_tag),
      .o_valid(o_valid),
      .o_angle(o_angle),
      .o_side (o_tag)
  );

endmodule
