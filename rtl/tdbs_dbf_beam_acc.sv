// =============================================================================
// tdbs_dbf_beam_acc.sv : bin accumulators and TX-group sums of one lane
// =============================================================================

module tdbs_dbf_beam_acc
  import tdbs_pkg::*;
  import tdbs_dbf_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_valid,
    input  logic signed [ROT_W-1:0] i_u_re      [      ROTS],
    input  logic signed [ROT_W-1:0] i_u_im      [      ROTS],
    input  logic        [ CH_W-1:0] i_ch,
    input  logic                    i_group_done,
    input  logic                    i_cell_done,
    input  logic        [      1:0] i_group,
    input  logic        [NTX_W-1:0] i_n_tx,
    output logic signed [ACC_W-1:0] o_s0_re     [GROUP_BINS],
    output logic signed [ACC_W-1:0] o_s0_im     [GROUP_BINS],
    output logic signed [SUM_W-1:0] o_a_re      [GROUP_BINS],
    output logic signed [SUM_W-1:0] o_a_im      [GROUP_BINS],
    output logic signed [SUM_W-1:0] o_d_re      [GROUP_BINS],
    output logic signed [SUM_W-1:0] o_d_im      [GROUP_BINS]
);

  logic [TX_W-1:0] tx;
  logic [RX_W-1:0] rx;

  assign tx = i_ch[CH_W-1:RX_W];
  assign rx = i_ch[RX_W-1:0];

  // ===========================================================================
  // Accumulation across one TX group
  // ===========================================================================
  logic signed [ACC_W-1:0] acc_re_r[NUM_BEAMS];
  logic signed [ACC_W-1:0] acc_im_r[NUM_BEAMS];
  logic signed [ACC_W-1:0] acc_re_nxt[NUM_BEAMS];
  logic signed [ACC_W-1:0] acc_im_nxt[NUM_BEAMS];
  logic signed [ACC_W-1:0] hold_re_r[HYPS-1][NUM_BEAMS];
  logic signed [ACC_W-1:0] hold_im_r[HYPS-1][NUM_BEAMS];
  logic signed [ACC_W-1:0] proc_re_r[HYPS][NUM_BEAMS];
  logic signed [ACC_W-1:0] proc_im_r[HYPS][NUM_BEAMS];

  // Bin b takes the rotation (ch * b) mod 32: W32 index from the low three
  // bits, then (-j)^q from the top two as an add or subtract of re or im.
  always_comb begin
    for (int b = 0; b < NUM_BEAMS; b++) begin
      logic [4:0] turn;
      logic signed [ROT_W-1:0] sel_re;
      logic signed [ROT_W-1:0] sel_im;
      logic signed [ACC_W-1:0] base_re;
      logic signed [ACC_W-1:0] base_im;
      turn    = 5'(i_ch * 5'(b));
      sel_re  = i_u_re[turn[2:0]];
      sel_im  = i_u_im[turn[2:0]];
      base_re = (rx == '0) ? '0 : acc_re_r[b];
      base_im = (rx == '0) ? '0 : acc_im_r[b];
      case (turn[4:3])
        2'd0: begin
          acc_re_nxt[b] = base_re + ACC_W'(sel_re);
          acc_im_nxt[b] = base_im + ACC_W'(sel_im);
        end
        2'd1: begin
          acc_re_nxt[b] = base_re + ACC_W'(sel_im);
          acc_im_nxt[b] = base_im - ACC_W'(sel_re);
        end
        2'd2: begin
          acc_re_nxt[b] = base_re - ACC_W'(sel_re);
          acc_im_nxt[b] = base_im - ACC_W'(sel_im);
        end
        default: begin
          acc_re_nxt[b] = base_re - ACC_W'(sel_im);
          acc_im_nxt[b] = base_im + ACC_W'(sel_re);
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      acc_re_r <= acc_re_nxt;
      acc_im_r <= acc_im_nxt;
    end
  end

  // group results, the final group goes straight to the processing set
  always_ff @(posedge i_clk) begin
    for (int group = 0; group < HYPS - 1; group++) begin
      if (i_group_done && !i_cell_done && tx == TX_W'(group)) begin
        hold_re_r[group] <= acc_re_nxt;
        hold_im_r[group] <= acc_im_nxt;
      end
    end
    if (i_cell_done) begin
      for (int group = 0; group < HYPS - 1; group++) begin
        if (tx == TX_W'(group)) begin
          proc_re_r[group] <= acc_re_nxt;
          proc_im_r[group] <= acc_im_nxt;
        end else begin
          proc_re_r[group] <= hold_re_r[group];
          proc_im_r[group] <= hold_im_r[group];
        end
      end
      proc_re_r[HYPS-1] <= acc_re_nxt;
      proc_im_r[HYPS-1] <= acc_im_nxt;
    end
  end

  // ===========================================================================
  // Stage I: eight bins with the TX-group sum and difference
  // ===========================================================================
  logic signed [ACC_W-1:0] s0_re_i[GROUP_BINS];
  logic signed [ACC_W-1:0] s0_im_i[GROUP_BINS];
  logic signed [SUM_W-1:0] a_re_i [GROUP_BINS];
  logic signed [SUM_W-1:0] a_im_i [GROUP_BINS];
  logic signed [SUM_W-1:0] d_re_i [GROUP_BINS];
  logic signed [SUM_W-1:0] d_im_i [GROUP_BINS];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < GROUP_BINS; i++) begin
      logic signed [ACC_W-1:0] s1_re;
      logic signed [ACC_W-1:0] s1_im;
      logic signed [ACC_W-1:0] s2_re;
      logic signed [ACC_W-1:0] s2_im;
      logic [BEAM_BIN_W-1:0] bin;
      bin   = {i_group, 3'(i)};
      s1_re = (i_n_tx >= 2'd2) ? proc_re_r[1][bin] : '0;
      s1_im = (i_n_tx >= 2'd2) ? proc_im_r[1][bin] : '0;
      s2_re = (i_n_tx == 2'd3) ? proc_re_r[2][bin] : '0;
      s2_im = (i_n_tx == 2'd3) ? proc_im_r[2][bin] : '0;
      s0_re_i[i] <= proc_re_r[0][bin];
      s0_im_i[i] <= proc_im_r[0][bin];
      a_re_i[i]  <= SUM_W'(s1_re) + SUM_W'(s2_re);
      a_im_i[i]  <= SUM_W'(s1_im) + SUM_W'(s2_im);
      d_re_i[i]  <= SUM_W'(s1_re) - SUM_W'(s2_re);
      d_im_i[i]  <= SUM_W'(s1_im) - SUM_W'(s2_im);
    end
  end

  assign o_s0_re = s0_re_i;
  assign o_s0_im = s0_im_i;
  assign o_a_re  = a_re_i;
  assign o_a_im  = a_im_i;
  assign o_d_re  = d_re_i;
  assign o_d_im  = d_im_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_cell_ends_group :
  assert property (@(posedge i_clk) i_cell_done |-> i_group_done);

  // only the first two TX groups of a cell are held
  a_held_group_in_range :
  assert property (@(posedge i_clk) i_group_done && !i_cell_done |-> tx < TX_W'(HYPS - 1));
`endif

endmodule
