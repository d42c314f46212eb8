// =============================================================================
// tdbs_dbf_beam_acc.sv : bin accumulators and TX-group sums of one part
// =============================================================================

module tdbs_dbf_beam_acc
  import tdbs_pkg::*;
  import tdbs_dbf_pkg::*;
#(
    parameter bit IMAG = 1'b0
) (
    input  logic                    i_clk,
    input  logic                    i_valid,
    input  logic signed [ROT_W-1:0] i_u_re      [      ROTS],
    input  logic signed [ROT_W-1:0] i_u_im      [      ROTS],
    input  logic        [ CH_W-1:0] i_ch,
    input  logic                    i_group_done,
    input  logic                    i_cell_done,
    input  logic        [      1:0] i_group,
    input  logic        [NTX_W-1:0] i_n_tx,
    output logic signed [ACC_W-1:0] o_s0        [GROUP_BINS],
    output logic signed [SUM_W-1:0] o_a         [GROUP_BINS],
    output logic signed [SUM_W-1:0] o_d         [GROUP_BINS]
);

  localparam int ROT_IDX_W = $clog2(ROTS);

  logic [TX_W-1:0] tx;
  logic [RX_W-1:0] rx;

  assign tx = i_ch[CH_W-1:RX_W];
  assign rx = i_ch[RX_W-1:0];

  // ===========================================================================
  // Accumulation across one TX group
  // ===========================================================================
  logic signed [ACC_W-1:0] acc_r[NUM_BEAMS];
  logic signed [ACC_W-1:0] acc_nxt[NUM_BEAMS];
  logic signed [ACC_W-1:0] hold_r[HYPS-1][NUM_BEAMS];
  logic signed [ACC_W-1:0] proc_r[HYPS][NUM_BEAMS];

  // Bin b takes the rotation (ch * b) mod 32: W32 index from the low three
  // bits, then (-j)^q from the top two as an add or subtract of re or im.
  // The other part enters with opposite signs in the two instances.
  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      logic [BEAM_BIN_W-1:0] turn;
      logic signed [ROT_W-1:0] own;
      logic signed [ROT_W-1:0] other;
      logic signed [ACC_W-1:0] base;
      turn  = BEAM_BIN_W'(i_ch * BEAM_BIN_W'(b));
      own   = IMAG ? i_u_im[turn[ROT_IDX_W-1:0]] : i_u_re[turn[ROT_IDX_W-1:0]];
      other = IMAG ? i_u_re[turn[ROT_IDX_W-1:0]] : i_u_im[turn[ROT_IDX_W-1:0]];
      base  = (rx == '0) ? '0 : acc_r[b];
      case ({
        IMAG, turn[BEAM_BIN_W-1:ROT_IDX_W]
      })
        3'b0_00, 3'b1_00: acc_nxt[b] = base + ACC_W'(own);
        3'b0_01, 3'b1_11: acc_nxt[b] = base + ACC_W'(other);
        3'b0_10, 3'b1_10: acc_nxt[b] = base - ACC_W'(own);
        default:          acc_nxt[b] = base - ACC_W'(other);
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      acc_r <= acc_nxt;
    end
  end

  // group results, the final group goes straight to the processing set
  always_ff @(posedge i_clk) begin
    for (int group = 0; group < HYPS - 1; group++) begin
      if (i_group_done && !i_cell_done && tx == TX_W'(group)) begin
        hold_r[group] <= acc_nxt;
      end
    end
    if (i_cell_done) begin
      for (int group = 0; group < HYPS - 1; group++) begin
        if (tx == TX_W'(group)) begin
          proc_r[group] <= acc_nxt;
        end else begin
          proc_r[group] <= hold_r[group];
        end
      end
      proc_r[HYPS-1] <= acc_nxt;
    end
  end

  // ===========================================================================
  // Stage I: eight bins with the TX-group sum and difference
  // ===========================================================================
  logic signed [ACC_W-1:0] s0_i[GROUP_BINS];
  logic signed [SUM_W-1:0] a_i [GROUP_BINS];
  logic signed [SUM_W-1:0] d_i [GROUP_BINS];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < GROUP_BINS; i++) begin
      logic signed [ACC_W-1:0] s1;
      logic signed [ACC_W-1:0] s2;
      logic [BEAM_BIN_W-1:0] bin;
      bin = {i_group, 3'(i)};
      s1  = (i_n_tx >= 2'd2) ? proc_r[1][bin] : '0;
      s2  = (i_n_tx == 2'd3) ? proc_r[2][bin] : '0;
      s0_i[i] <= proc_r[0][bin];
      a_i[i]  <= SUM_W'(s1) + SUM_W'(s2);
      d_i[i]  <= SUM_W'(s1) - SUM_W'(s2);
    end
  end

  assign o_s0 = s0_i;
  assign o_a  = a_i;
  assign o_d  = d_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_cell_ends_group :
  assert property (@(posedge i_clk) i_cell_done |-> i_group_done);
`endif

endmodule
