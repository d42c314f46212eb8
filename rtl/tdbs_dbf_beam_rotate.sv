// =============================================================================
// tdbs_dbf_beam_rotate.sv : hypothesis spectra from the TX-group sums
// =============================================================================

module tdbs_dbf_beam_rotate
  import tdbs_pkg::*;
  import tdbs_dbf_pkg::*;
(
    input  logic                     i_clk,
    input  logic signed [ ACC_W-1:0] i_s0_re  [GROUP_BINS],
    input  logic signed [ ACC_W-1:0] i_s0_im  [GROUP_BINS],
    input  logic signed [ SUM_W-1:0] i_a_re   [GROUP_BINS],
    input  logic signed [ SUM_W-1:0] i_a_im   [GROUP_BINS],
    input  logic signed [ SUM_W-1:0] i_d_re   [GROUP_BINS],
    input  logic signed [ SUM_W-1:0] i_d_im   [GROUP_BINS],
    input  comb_e                    i_comb_i,
    input  comb_e                    i_comb_j,
    output logic signed [BEAM_W-1:0] o_beam_re[GROUP_BINS],
    output logic signed [BEAM_W-1:0] o_beam_im[GROUP_BINS]
);

  localparam int PROD_W = SUM_W + 16;

  // ===========================================================================
  // Constant multiply
  // ===========================================================================
  // The constant is taken as the signed digits 2^15 - 2^12 - 2^8 - 2^5 - 2^3
  // + 2^1, six terms where its binary form has ten.
  function automatic logic signed [PROD_W-1:0] times_s3(input logic signed [SUM_W-1:0] value);
    logic signed [PROD_W-1:0] wide;
    wide = PROD_W'(value);
    return (wide <<< 15) - (wide <<< 12) - (wide <<< 8) - (wide <<< 5) - (wide <<< 3) + (wide <<< 1);
  endfunction

  // rnd_15(p) = (p >>> 15) + p[14] = (p + 2^14) >>> 15, so the rounding is
  // one more term of the constant multiply
  function automatic logic signed [BEAM_W-1:0] round_s3(input logic signed [SUM_W-1:0] value);
    logic signed [PROD_W-1:0] prod;
    prod = times_s3(value) + PROD_W'(1 << 14);
    return BEAM_W'(prod >>> 15);
  endfunction

  // ===========================================================================
  // Stage J: rounded sqrt(3)/2 products and the part of the sum without them
  // ===========================================================================
  logic signed [BEAM_W-1:0] base_re_j[GROUP_BINS];
  logic signed [BEAM_W-1:0] base_im_j[GROUP_BINS];
  logic signed [BEAM_W-1:0] s3_re_j  [GROUP_BINS];
  logic signed [BEAM_W-1:0] s3_im_j  [GROUP_BINS];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < GROUP_BINS; i++) begin
      logic signed [BEAM_W-1:0] s0_re;
      logic signed [BEAM_W-1:0] s0_im;
      logic signed [BEAM_W-1:0] a_re;
      logic signed [BEAM_W-1:0] a_im;
      s0_re = BEAM_W'(i_s0_re[i]);
      s0_im = BEAM_W'(i_s0_im[i]);
      a_re  = BEAM_W'(i_a_re[i]);
      a_im  = BEAM_W'(i_a_im[i]);
      s3_re_j[i] <= round_s3(i_d_re[i]);
      s3_im_j[i] <= round_s3(i_d_im[i]);
      case (i_comb_i)
        COMB_SUM: begin
          base_re_j[i] <= s0_re + a_re;
          base_im_j[i] <= s0_im + a_im;
        end
        COMB_DIFF: begin
          base_re_j[i] <= s0_re - a_re;
          base_im_j[i] <= s0_im - a_im;
        end
        default: begin
          base_re_j[i] <= s0_re - (a_re >>> 1);
          base_im_j[i] <= s0_im - (a_im >>> 1);
        end
      endcase
    end
  end

  // ===========================================================================
  // Stage K: hypothesis spectrum
  // ===========================================================================
  // The +1 and -1 hypotheses share one product and differ only in its sign.
  logic signed [BEAM_W-1:0] beam_re_k[GROUP_BINS];
  logic signed [BEAM_W-1:0] beam_im_k[GROUP_BINS];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < GROUP_BINS; i++) begin
      logic                     use_product;
      logic                     negate_re;
      logic                     negate_im;
      logic signed [BEAM_W-1:0] term_re;
      logic signed [BEAM_W-1:0] term_im;
      use_product = i_comb_j == COMB_PLUS || i_comb_j == COMB_MINUS;
      negate_re = i_comb_j == COMB_MINUS;
      negate_im = i_comb_j == COMB_PLUS;
      term_re = use_product ? s3_im_j[i] : '0;
      term_im = use_product ? s3_re_j[i] : '0;
      beam_re_k[i] <= base_re_j[i] + (term_re ^ {BEAM_W{negate_re}}) + BEAM_W'(negate_re);
      beam_im_k[i] <= base_im_j[i] + (term_im ^ {BEAM_W{negate_im}}) + BEAM_W'(negate_im);
    end
  end

  assign o_beam_re = beam_re_k;
  assign o_beam_im = beam_im_k;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if ((1 << 15) - (1 << 12) - (1 << 8) - (1 << 5) - (1 << 3) + (1 << 1) != S3_CONST) begin : g_s3_digits
    $error("times_s3 digits differ from S3_CONST");
  end

  // the shifted digits against a plain multiply of the same difference
  for (genvar i = 0; i < GROUP_BINS; i++) begin : g_check
    a_s3_digits_re :
    assert property (@(posedge i_clk) round_s3(
        i_d_re[i]
    ) == BEAM_W'((PROD_W'(i_d_re[i]) * PROD_W'(S3_CONST) + PROD_W'(1 << 14)) >>> 15));

    a_s3_digits_im :
    assert property (@(posedge i_clk) round_s3(
        i_d_im[i]
    ) == BEAM_W'((PROD_W'(i_d_im[i]) * PROD_W'(S3_CONST) + PROD_W'(1 << 14)) >>> 15));
  end
`endif

endmodule
