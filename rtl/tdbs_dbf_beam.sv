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

  typedef struct packed {
    logic       valid;
    logic [1:0] hyp;
    logic [1:0] group;
    comb_e      comb;
    logic       last_cell;
    cell_info_t cell_info;
  } seq_ctl_t;

  // ===========================================================================
  // Channel decode
  // ===========================================================================
  logic [TX_W-1:0] tx;
  logic [RX_W-1:0] rx;
  logic            group_done;
  logic            cell_done;

  assign tx         = i_info.ch[CH_W-1:RX_W];
  assign rx         = i_info.ch[RX_W-1:0];
  assign group_done = i_valid && rx == RX_W'(NUM_RX - 1);
  assign cell_done  = group_done && {1'b0, tx} == 3'(i_info.cell_info.n_tx) - 3'd1;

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
    logic signed [ ACC_W-1:0] s0_re_i  [GROUP_BINS];
    logic signed [ ACC_W-1:0] s0_im_i  [GROUP_BINS];
    logic signed [ SUM_W-1:0] a_re_i   [GROUP_BINS];
    logic signed [ SUM_W-1:0] a_im_i   [GROUP_BINS];
    logic signed [ SUM_W-1:0] d_re_i   [GROUP_BINS];
    logic signed [ SUM_W-1:0] d_im_i   [GROUP_BINS];
    logic signed [BEAM_W-1:0] beam_re_k[GROUP_BINS];
    logic signed [BEAM_W-1:0] beam_im_k[GROUP_BINS];
    logic        [ POW_W-1:0] power_m  [GROUP_BINS];
    logic        [ LOG_W-1:0] log_o    [GROUP_BINS];

    // accumulation and stage I, one instance a part
    tdbs_dbf_beam_acc #(
        .IMAG(1'b0)
    ) u_acc_re (
        .i_clk       (i_clk),
        .i_valid     (i_valid),
        .i_u_re      (i_u_re[lane]),
        .i_u_im      (i_u_im[lane]),
        .i_ch        (i_info.ch),
        .i_group_done(group_done),
        .i_cell_done (cell_done),
        .i_group     (issue.group),
        .i_n_tx      (seq_cell_r.n_tx),
        .o_s0        (s0_re_i),
        .o_a         (a_re_i),
        .o_d         (d_re_i)
    );

    tdbs_dbf_beam_acc #(
        .IMAG(1'b1)
    ) u_acc_im (
        .i_clk       (i_clk),
        .i_valid     (i_valid),
        .i_u_re      (i_u_re[lane]),
        .i_u_im      (i_u_im[lane]),
        .i_ch        (i_info.ch),
        .i_group_done(group_done),
        .i_cell_done (cell_done),
        .i_group     (issue.group),
        .i_n_tx      (seq_cell_r.n_tx),
        .o_s0        (s0_im_i),
        .o_a         (a_im_i),
        .o_d         (d_im_i)
    );

    // stages J and K
    tdbs_dbf_beam_rotate u_rotate (
        .i_clk    (i_clk),
        .i_s0_re  (s0_re_i),
        .i_s0_im  (s0_im_i),
        .i_a_re   (a_re_i),
        .i_a_im   (a_im_i),
        .i_d_re   (d_re_i),
        .i_d_im   (d_im_i),
        .i_comb_i (ctl_r[ST_I].comb),
        .i_comb_j (ctl_r[ST_J].comb),
        .o_beam_re(beam_re_k),
        .o_beam_im(beam_im_k)
    );

    // stages L and M
    tdbs_dbf_beam_power u_power (
        .i_clk    (i_clk),
        .i_beam_re(beam_re_k),
        .i_beam_im(beam_im_k),
        .o_power  (power_m)
    );

    // stages N and O
    tdbs_dbf_beam_log u_log (
        .i_clk  (i_clk),
        .i_power(power_m),
        .o_log  (log_o)
    );

    // stages N to R
    tdbs_dbf_beam_peak u_peak (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_power(power_m),
        .i_log  (log_o),
        .i_valid(ctl_r[ST_P].valid),
        .i_hyp  (ctl_r[ST_P].hyp),
        .i_group(ctl_r[ST_P].group),
        .i_done (done_valid_r),
        .o_peaks(o_peaks[lane])
    );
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
  a_cell_start_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   cell_done |-> !seq_active_r || issue.last_cell);

  a_tx_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> {1'b0, tx} < 3'(i_info.cell_info.n_tx));

  a_ntx_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid |-> i_info.cell_info.n_tx != 2'd0);
`endif

endmodule
