// =============================================================================
// tdbs_dbf_beam.sv : beam spectra, hypothesis powers and peaks
// =============================================================================

module tdbs_dbf_beam
  import tdbs_pkg::*;
  import tdbs_dbf_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,
    input  logic                    i_valid,
    input  logic signed [ROT_W-1:0] i_u_re [LANES][ROTS],
    input  logic signed [ROT_W-1:0] i_u_im [LANES][ROTS],
    input  smp_info_t               i_info,
    output logic                    o_valid,
    output hyp_peak_t               o_peaks[LANES][HYPS],
    output cell_info_t              o_cell,
    output logic                    o_busy
);

  localparam int PROD_W = SUM_W + 16;
  localparam int SQ_W = 2 * BEAM_W - 1;
  localparam int MAG_W = BEAM_W - 1;

  // ===========================================================================
  // Arithmetic helpers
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

  // x^2 = y^2 + s (2y + 1) with y the one's complement magnitude and s the
  // sign. Each cross product of y is added once, which halves the partial
  // products of a signed multiply.
  function automatic logic [SQ_W-1:0] square(input logic signed [BEAM_W-1:0] value);
    logic [MAG_W-1:0] mag;
    logic [ SQ_W-1:0] sum;
    mag = value[MAG_W-1:0] ^ {MAG_W{value[BEAM_W-1]}};
    sum = value[BEAM_W-1] ? SQ_W'({mag, 1'b1}) : '0;
    for (int i = 0; i < MAG_W; i++) begin
      sum = sum + ((SQ_W'({mag >> (i + 1), 2'b01}) << (2 * i)) & {SQ_W{mag[i]}});
    end
    return sum;
  endfunction

  typedef struct packed {
    logic       valid;
    logic [1:0] hyp;
    logic [1:0] group;
    comb_e      comb;
    logic       last_cell;
    cell_info_t cell_info;
  } seq_ctl_t;

  // ===========================================================================
  // Accumulation across one TX group
  // ===========================================================================
  logic [TX_W-1:0] tx;
  logic [RX_W-1:0] rx;
  logic            group_done;
  logic            cell_done;

  assign tx         = i_info.ch[CH_W-1:RX_W];
  assign rx         = i_info.ch[RX_W-1:0];
  assign group_done = i_valid && rx == RX_W'(NUM_RX - 1);
  assign cell_done  = group_done && {1'b0, tx} == 3'(i_info.cell_info.n_tx) - 3'd1;

  logic signed [ACC_W-1:0] acc_re_r[LANES][NUM_BEAMS];
  logic signed [ACC_W-1:0] acc_im_r[LANES][NUM_BEAMS];
  logic signed [ACC_W-1:0] acc_re_nxt[LANES][NUM_BEAMS];
  logic signed [ACC_W-1:0] acc_im_nxt[LANES][NUM_BEAMS];
  logic signed [ACC_W-1:0] hold_re_r[LANES][HYPS-1][NUM_BEAMS];
  logic signed [ACC_W-1:0] hold_im_r[LANES][HYPS-1][NUM_BEAMS];
  logic signed [ACC_W-1:0] proc_re_r[LANES][HYPS][NUM_BEAMS];
  logic signed [ACC_W-1:0] proc_im_r[LANES][HYPS][NUM_BEAMS];

  // Bin b takes the rotation (ch * b) mod 32: W32 index from the low three
  // bits, then (-j)^q from the top two as an add or subtract of re or im.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int b = 0; b < NUM_BEAMS; b++) begin
        logic [4:0] turn;
        logic signed [ROT_W-1:0] sel_re;
        logic signed [ROT_W-1:0] sel_im;
        logic signed [ACC_W-1:0] base_re;
        logic signed [ACC_W-1:0] base_im;
        turn    = 5'(i_info.ch * 5'(b));
        sel_re  = i_u_re[lane][turn[2:0]];
        sel_im  = i_u_im[lane][turn[2:0]];
        base_re = (rx == '0) ? '0 : acc_re_r[lane][b];
        base_im = (rx == '0) ? '0 : acc_im_r[lane][b];
        case (turn[4:3])
          2'd0: begin
            acc_re_nxt[lane][b] = base_re + ACC_W'(sel_re);
            acc_im_nxt[lane][b] = base_im + ACC_W'(sel_im);
          end
          2'd1: begin
            acc_re_nxt[lane][b] = base_re + ACC_W'(sel_im);
            acc_im_nxt[lane][b] = base_im - ACC_W'(sel_re);
          end
          2'd2: begin
            acc_re_nxt[lane][b] = base_re - ACC_W'(sel_re);
            acc_im_nxt[lane][b] = base_im - ACC_W'(sel_im);
          end
          default: begin
            acc_re_nxt[lane][b] = base_re - ACC_W'(sel_im);
            acc_im_nxt[lane][b] = base_im + ACC_W'(sel_re);
          end
        endcase
      end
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
    for (int lane = 0; lane < LANES; lane++) begin
      for (int group = 0; group < HYPS - 1; group++) begin
        if (group_done && !cell_done && tx == TX_W'(group)) begin
          hold_re_r[lane][group] <= acc_re_nxt[lane];
          hold_im_r[lane][group] <= acc_im_nxt[lane];
        end
      end
      if (cell_done) begin
        for (int group = 0; group < HYPS - 1; group++) begin
          if (tx == TX_W'(group)) begin
            proc_re_r[lane][group] <= acc_re_nxt[lane];
            proc_im_r[lane][group] <= acc_im_nxt[lane];
          end else begin
            proc_re_r[lane][group] <= hold_re_r[lane][group];
            proc_im_r[lane][group] <= hold_im_r[lane][group];
          end
        end
        proc_re_r[lane][HYPS-1] <= acc_re_nxt[lane];
        proc_im_r[lane][HYPS-1] <= acc_im_nxt[lane];
      end
    end
  end

  // ===========================================================================
  // Sequencer: eight bins of one hypothesis a cycle
  // ===========================================================================
  logic             seq_active_r;
  logic       [3:0] seq_count_r;
  cell_info_t       seq_cell_r;
  logic       [3:0] seq_last_count;
  seq_ctl_t         issue;

  assign seq_last_count = {seq_cell_r.n_tx, 2'b11};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      seq_active_r <= 1'b0;
      seq_count_r  <= '0;
    end else if (cell_done) begin
      seq_active_r <= 1'b1;
      seq_count_r  <= '0;
    end else if (seq_active_r) begin
      seq_count_r <= seq_count_r + 4'd1;
      if (seq_count_r == seq_last_count - 4'd4) begin
        seq_active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (cell_done) begin
      seq_cell_r <= i_info.cell_info;
    end
  end

  always_comb begin
    issue.valid     = seq_active_r;
    issue.hyp       = seq_count_r[3:2];
    issue.group     = seq_count_r[1:0];
    issue.last_cell = seq_count_r == seq_last_count - 4'd4;
    issue.cell_info = seq_cell_r;
    case ({
      seq_cell_r.n_tx, seq_count_r[3:2]
    })
      {2'd2, 2'd1} : issue.comb = COMB_DIFF;
      {2'd3, 2'd1} : issue.comb = COMB_PLUS;
      {2'd3, 2'd2} : issue.comb = COMB_MINUS;
      default:       issue.comb = COMB_SUM;
    endcase
  end

  // ===========================================================================
  // Control pipeline, stages I (select) to P (group peak)
  // ===========================================================================
  localparam int ST_I = 0;
  localparam int ST_J = 1;
  localparam int ST_P = 7;
  localparam int CTL_STAGES = 8;

  seq_ctl_t ctl_r[CTL_STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int stage = 0; stage < CTL_STAGES; stage++) begin
        ctl_r[stage].valid <= 1'b0;
      end
    end else begin
      ctl_r[ST_I].valid <= issue.valid;
      for (int stage = 1; stage < CTL_STAGES; stage++) begin
        ctl_r[stage].valid <= ctl_r[stage-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    {ctl_r[ST_I].hyp, ctl_r[ST_I].group, ctl_r[ST_I].comb, ctl_r[ST_I].last_cell,
     ctl_r[ST_I].cell_info} <= {
      issue.hyp, issue.group, issue.comb, issue.last_cell, issue.cell_info
    };
    for (int stage = 1; stage < CTL_STAGES; stage++) begin
      {ctl_r[stage].hyp, ctl_r[stage].group, ctl_r[stage].comb, ctl_r[stage].last_cell,
       ctl_r[stage].cell_info} <= {
        ctl_r[stage-1].hyp,
        ctl_r[stage-1].group,
        ctl_r[stage-1].comb,
        ctl_r[stage-1].last_cell,
        ctl_r[stage-1].cell_info
      };
    end
  end

  // ===========================================================================
  // Lane datapaths
  // ===========================================================================
  logic       out_valid_r;
  cell_info_t out_cell_r;
  logic       done_valid_r;
  cell_info_t done_cell_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic signed [     ACC_W-1:0] s0_re_i           [  GROUP_BINS];
    logic signed [     ACC_W-1:0] s0_im_i           [  GROUP_BINS];
    logic signed [     SUM_W-1:0] a_re_i            [  GROUP_BINS];
    logic signed [     SUM_W-1:0] a_im_i            [  GROUP_BINS];
    logic signed [     SUM_W-1:0] d_re_i            [  GROUP_BINS];
    logic signed [     SUM_W-1:0] d_im_i            [  GROUP_BINS];
    logic signed [    BEAM_W-1:0] base_re_j         [  GROUP_BINS];
    logic signed [    BEAM_W-1:0] base_im_j         [  GROUP_BINS];
    logic signed [    BEAM_W-1:0] s3_re_j           [  GROUP_BINS];
    logic signed [    BEAM_W-1:0] s3_im_j           [  GROUP_BINS];
    logic signed [    BEAM_W-1:0] beam_re_k         [  GROUP_BINS];
    logic signed [    BEAM_W-1:0] beam_im_k         [  GROUP_BINS];
    logic        [      SQ_W-1:0] sq_re_l           [  GROUP_BINS];
    logic        [      SQ_W-1:0] sq_im_l           [  GROUP_BINS];
    logic        [     POW_W-1:0] power_m           [  GROUP_BINS];
    logic        [     POW_W-1:0] power_n           [  GROUP_BINS];
    logic        [    LEAD_W-1:0] lead_n            [  GROUP_BINS];
    logic        [     POW_W-1:0] max1_val_n        [GROUP_BINS/2];
    logic        [           2:0] max1_idx_n        [GROUP_BINS/2];
    logic        [     POW_W-1:0] max2_val_o        [GROUP_BINS/4];
    logic        [           2:0] max2_idx_o        [GROUP_BINS/4];
    logic        [     POW_W-1:0] max3_val_p;
    logic        [           2:0] max3_idx_p;
    logic        [     POW_W-1:0] best_val_r;
    logic        [BEAM_BIN_W-1:0] best_bin_r;
    logic        [     POW_W-1:0] best_val_nxt;
    logic        [BEAM_BIN_W-1:0] best_bin_nxt;
    logic        [           7:0] frac_o            [  GROUP_BINS];
    logic        [           7:0] mant_o            [  GROUP_BINS];
    logic        [     LOG_W-1:0] log_o             [  GROUP_BINS];
    logic        [     LOG_W-1:0] log_p             [  GROUP_BINS];
    logic        [     LOG_W-1:0] first_log_r;
    logic        [     LOG_W-1:0] prev_log_r;
    logic        [     LOG_W-1:0] below_r;
    logic        [     LOG_W-1:0] center_r;
    logic        [     LOG_W-1:0] above_r;
    logic        [     LOG_W-1:0] below_nxt;
    logic        [     LOG_W-1:0] center_nxt;
    logic        [     LOG_W-1:0] above_nxt;
    logic                         below_pending_r;
    logic                         above_pending_r;
    logic                         below_pending_nxt;
    logic                         above_pending_nxt;
    hyp_peak_t                    peak_r            [        HYPS];
    hyp_peak_t                    peaks_r           [        HYPS];

    // stage I: select eight bins and form the TX-group sum and difference
    always_ff @(posedge i_clk) begin
      for (int i = 0; i < GROUP_BINS; i++) begin
        logic signed [ACC_W-1:0] s1_re;
        logic signed [ACC_W-1:0] s1_im;
        logic signed [ACC_W-1:0] s2_re;
        logic signed [ACC_W-1:0] s2_im;
        logic [BEAM_BIN_W-1:0] bin;
        bin   = {issue.group, 3'(i)};
        s1_re = (seq_cell_r.n_tx >= 2'd2) ? proc_re_r[lane][1][bin] : '0;
        s1_im = (seq_cell_r.n_tx >= 2'd2) ? proc_im_r[lane][1][bin] : '0;
        s2_re = (seq_cell_r.n_tx == 2'd3) ? proc_re_r[lane][2][bin] : '0;
        s2_im = (seq_cell_r.n_tx == 2'd3) ? proc_im_r[lane][2][bin] : '0;
        s0_re_i[i] <= proc_re_r[lane][0][bin];
        s0_im_i[i] <= proc_im_r[lane][0][bin];
        a_re_i[i]  <= SUM_W'(s1_re) + SUM_W'(s2_re);
        a_im_i[i]  <= SUM_W'(s1_im) + SUM_W'(s2_im);
        d_re_i[i]  <= SUM_W'(s1_re) - SUM_W'(s2_re);
        d_im_i[i]  <= SUM_W'(s1_im) - SUM_W'(s2_im);
      end
    end

    // stage J: rounded sqrt(3)/2 products and the part of the sum without them
    always_ff @(posedge i_clk) begin
      for (int i = 0; i < GROUP_BINS; i++) begin
        logic signed [BEAM_W-1:0] s0_re;
        logic signed [BEAM_W-1:0] s0_im;
        logic signed [BEAM_W-1:0] a_re;
        logic signed [BEAM_W-1:0] a_im;
        s0_re = BEAM_W'(s0_re_i[i]);
        s0_im = BEAM_W'(s0_im_i[i]);
        a_re  = BEAM_W'(a_re_i[i]);
        a_im  = BEAM_W'(a_im_i[i]);
        s3_re_j[i] <= round_s3(d_re_i[i]);
        s3_im_j[i] <= round_s3(d_im_i[i]);
        case (ctl_r[ST_I].comb)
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

    // stage K: hypothesis spectrum. The +1 and -1 hypotheses share one
    // product and differ only in its sign.
    always_ff @(posedge i_clk) begin
      for (int i = 0; i < GROUP_BINS; i++) begin
        logic                     use_product;
        logic                     negate_re;
        logic                     negate_im;
        logic signed [BEAM_W-1:0] term_re;
        logic signed [BEAM_W-1:0] term_im;
        use_product = ctl_r[ST_J].comb == COMB_PLUS || ctl_r[ST_J].comb == COMB_MINUS;
        negate_re = ctl_r[ST_J].comb == COMB_MINUS;
        negate_im = ctl_r[ST_J].comb == COMB_PLUS;
        term_re = use_product ? s3_im_j[i] : '0;
        term_im = use_product ? s3_re_j[i] : '0;
        beam_re_k[i] <= base_re_j[i] + (term_re ^ {BEAM_W{negate_re}}) + BEAM_W'(negate_re);
        beam_im_k[i] <= base_im_j[i] + (term_im ^ {BEAM_W{negate_im}}) + BEAM_W'(negate_im);
      end
    end

    // stage L: squares
    always_ff @(posedge i_clk) begin
      for (int i = 0; i < GROUP_BINS; i++) begin
        sq_re_l[i] <= square(beam_re_k[i]);
        sq_im_l[i] <= square(beam_im_k[i]);
      end
    end

    // stage M: power
    always_ff @(posedge i_clk) begin
      for (int i = 0; i < GROUP_BINS; i++) begin
        power_m[i] <= POW_W'(sq_re_l[i]) + POW_W'(sq_im_l[i]);
      end
    end

    // stage N: first max level and leading one
    always_ff @(posedge i_clk) begin
      for (int i = 0; i < GROUP_BINS / 2; i++) begin
        if (power_m[2*i] >= power_m[2*i+1]) begin
          max1_val_n[i] <= power_m[2*i];
          max1_idx_n[i] <= 3'(2 * i);
        end else begin
          max1_val_n[i] <= power_m[2*i+1];
          max1_idx_n[i] <= 3'(2 * i + 1);
        end
      end
      for (int i = 0; i < GROUP_BINS; i++) begin
        logic [LEAD_W-1:0] lead;
        lead = '0;
        for (int bit_index = 0; bit_index < POW_W; bit_index++) begin
          if (power_m[i][bit_index]) begin
            lead = LEAD_W'(bit_index);
          end
        end
        lead_n[i]  <= lead;
        power_n[i] <= power_m[i];
      end
    end

    // stage O: second max level and log2q
    for (genvar i = 0; i < GROUP_BINS; i++) begin : g_log
      assign mant_o[i] = 8'((power_n[i] << (LEAD_W'(POW_W - 1) - lead_n[i])) >> (POW_W - 9));

      tdbs_log_lut u_lut (
          .i_mant(mant_o[i]),
          .o_frac(frac_o[i])
      );
    end

    always_ff @(posedge i_clk) begin
      for (int i = 0; i < GROUP_BINS / 4; i++) begin
        if (max1_val_n[2*i] >= max1_val_n[2*i+1]) begin
          max2_val_o[i] <= max1_val_n[2*i];
          max2_idx_o[i] <= max1_idx_n[2*i];
        end else begin
          max2_val_o[i] <= max1_val_n[2*i+1];
          max2_idx_o[i] <= max1_idx_n[2*i+1];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int i = 0; i < GROUP_BINS; i++) begin
        log_o[i] <= (power_n[i] == '0) ? '0 : {2'b00, lead_n[i], frac_o[i]};
      end
    end

    // stage P: group maximum, earlier bin on a tie
    always_ff @(posedge i_clk) begin
      log_p <= log_o;
      if (max2_val_o[0] >= max2_val_o[1]) begin
        max3_val_p <= max2_val_o[0];
        max3_idx_p <= max2_idx_o[0];
      end else begin
        max3_val_p <= max2_val_o[1];
        max3_idx_p <= max2_idx_o[1];
      end
    end

    // stage Q: running peak of the hypothesis
    always_comb begin
      best_val_nxt = best_val_r;
      best_bin_nxt = best_bin_r;
      if (ctl_r[ST_P].group == 2'd0 || max3_val_p > best_val_r) begin
        best_val_nxt = max3_val_p;
        best_bin_nxt = {ctl_r[ST_P].group, max3_idx_p};
      end
    end

    // Log powers either side of the running peak. A neighbour in the next
    // group is filled in one group later, and bin 31 (below a peak at bin 0)
    // only when the last group arrives.
    always_comb begin
      logic [2:0] index;
      logic       first_group;
      logic       last_group;
      index             = max3_idx_p;
      first_group       = ctl_r[ST_P].group == 2'd0;
      last_group        = ctl_r[ST_P].group == 2'd3;
      below_nxt         = below_r;
      center_nxt        = center_r;
      above_nxt         = above_r;
      below_pending_nxt = below_pending_r && !last_group;
      above_pending_nxt = 1'b0;
      if (above_pending_r) begin
        above_nxt = log_p[0];
      end
      if (below_pending_r && last_group) begin
        below_nxt = log_p[GROUP_BINS-1];
      end
      if (first_group || max3_val_p > best_val_r) begin
        center_nxt        = log_p[index];
        below_pending_nxt = first_group && index == 3'd0;
        above_pending_nxt = !last_group && index == 3'(GROUP_BINS - 1);
        if (index != 3'd0) begin
          below_nxt = log_p[index-3'd1];
        end else begin
          below_nxt = prev_log_r;
        end
        if (index != 3'(GROUP_BINS - 1)) begin
          above_nxt = log_p[index+3'd1];
        end else begin
          above_nxt = first_log_r;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        below_pending_r <= 1'b0;
        above_pending_r <= 1'b0;
      end else if (ctl_r[ST_P].valid) begin
        below_pending_r <= below_pending_nxt;
        above_pending_r <= above_pending_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (ctl_r[ST_P].valid) begin
        best_val_r <= best_val_nxt;
        best_bin_r <= best_bin_nxt;
        below_r    <= below_nxt;
        center_r   <= center_nxt;
        above_r    <= above_nxt;
        prev_log_r <= log_p[GROUP_BINS-1];
        if (ctl_r[ST_P].group == 2'd0) begin
          first_log_r <= log_p[0];
        end
        if (ctl_r[ST_P].group == 2'd3) begin
          peak_r[ctl_r[ST_P].hyp].power  <= best_val_nxt;
          peak_r[ctl_r[ST_P].hyp].bin    <= best_bin_nxt;
          peak_r[ctl_r[ST_P].hyp].below  <= below_nxt;
          peak_r[ctl_r[ST_P].hyp].center <= center_nxt;
          peak_r[ctl_r[ST_P].hyp].above  <= above_nxt;
        end
      end
    end

    // stage R: peaks of the cell
    always_ff @(posedge i_clk) begin
      if (done_valid_r) begin
        peaks_r <= peak_r;
      end
    end

    assign o_peaks[lane] = peaks_r;
  end

  // ===========================================================================
  // Cell completion
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      done_valid_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      done_valid_r <= ctl_r[ST_P].valid && ctl_r[ST_P].group == 2'd3 && ctl_r[ST_P].last_cell;
      out_valid_r  <= done_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    done_cell_r <= ctl_r[ST_P].cell_info;
    if (done_valid_r) begin
      out_cell_r <= done_cell_r;
    end
  end

  assign o_valid = out_valid_r;
  assign o_cell  = out_cell_r;

  always_comb begin
    o_busy = seq_active_r || done_valid_r || out_valid_r;
    for (int stage = 0; stage < CTL_STAGES; stage++) begin
      o_busy = o_busy || ctl_r[stage].valid;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  if ((1 << 15) - (1 << 12) - (1 << 8) - (1 << 5) - (1 << 3) + (1 << 1) != S3_CONST) begin : g_s3_digits
    $error("times_s3 digits differ from S3_CONST");
  end

  a_cell_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   cell_done |-> !seq_active_r || issue.last_cell);

  a_tx_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> {1'b0, tx} < 3'(i_info.cell_info.n_tx));

  a_ntx_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> i_info.cell_info.n_tx != 2'd0);

  // the groups of one hypothesis are issued back to back
  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    a_next_group_follows :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                     g_lane[lane].above_pending_r |-> ctl_r[ST_P].valid && ctl_r[ST_P].group != 2'd0);
  end
`endif

endmodule
