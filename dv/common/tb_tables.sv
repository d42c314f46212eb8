// =============================================================================
// tb_tables.sv : every constant table in one testbench
// =============================================================================

module tb_tables (
    input  logic [10:0] i_sine,
    output logic [14:0] o_cos,
    output logic [14:0] o_asin,
    input  logic [ 7:0] i_mant,
    output logic [ 7:0] o_frac,
    output logic [ 8:0] o_exp,
    input  logic [ 8:0] i_index,
    output logic [15:0] o_quarter,
    output logic [31:0] o_rfft_twiddle,
    input  logic [ 7:0] i_dfft_index,
    output logic [31:0] o_dfft_twiddle
);

  tdbs_cos_lut u_cos (
      .i_sine(i_sine),
      .o_cos (o_cos)
  );

  tdbs_dbsm_asin_lut u_asin (
      .i_sine(i_sine),
      .o_asin(o_asin)
  );

  tdbs_log_lut u_log (
      .i_mant(i_mant),
      .o_frac(o_frac)
  );

  tdbs_exp_lut u_exp (
      .i_frac(i_mant),
      .o_mant(o_exp)
  );

  tdbs_dbf_quarter_rom u_quarter (
      .i_index(i_index),
      .o_value(o_quarter)
  );

  tdbs_rfft_twiddle_rom u_rfft (
      .i_index(i_index),
      .o_value(o_rfft_twiddle)
  );

  tdbs_dfft_twiddle_rom u_dfft (
      .i_index(i_dfft_index),
      .o_value(o_dfft_twiddle)
  );

endmodule
