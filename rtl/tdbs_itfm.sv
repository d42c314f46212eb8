// =============================================================================
// tdbs_itfm.sv : chirp store and interference mitigation
// =============================================================================

module tdbs_itfm
  import tdbs_pkg::*;
  import tdbs_itfm_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  ctx_t      [NUM_CTX-1:0] i_ctx,
    input  logic                    i_soft_reset,
    input  logic                    i_beat_valid,
    output logic                    o_beat_ready,
    input  ing_beat_t               i_beat,
    output logic                    o_smp_valid,
    input  logic                    i_smp_ready,
    output smp_t                    o_smp
);

  // ITFM_CTRL fields of every tag
  logic [NUM_CTX-1:0]      itfm_enable;
  logic [NUM_CTX-1:0][1:0] itfm_dilate;
  logic [NUM_CTX-1:0][7:0] itfm_factor;
  logic [NUM_CTX-1:0][3:0] itfm_whole;

  for (genvar t = 0; t < NUM_CTX; t++) begin : g_itfm_cfg
    assign itfm_enable[t] = i_ctx[t].cfg.itfm_enable;
    assign itfm_dilate[t] = i_ctx[t].cfg.itfm_dilate;
    assign itfm_factor[t] = i_ctx[t].cfg.itfm_factor;
    assign itfm_whole[t]  = i_ctx[t].cfg.itfm_whole;
  end

  localparam int unsigned IDX_W = $clog2(MAX_NS);
  localparam int unsigned BEAT_W = $bits(ing_beat_t);

  logic core_rst_n;

  assign core_rst_n = i_rst_n && !i_soft_reset;

  // ===========================================================================
  // Input skid
  // ===========================================================================
  logic      skid_ready;
  logic      in_valid;
  logic      in_ready;
  ing_beat_t in_beat;

  tdbs_skid #(
      .WIDTH(BEAT_W)
  ) u_in_skid (
      .i_clk  (i_clk),
      .i_rst_n(core_rst_n),
      .i_valid(i_beat_valid && !i_soft_reset),
      .o_ready(skid_ready),
      .i_data (i_beat),
      .o_valid(in_valid),
      .i_ready(in_ready),
      .o_data (in_beat)
  );

  // Ready comes straight from the skid register, so no input reaches it in
  // the same cycle. A beat taken in the first soft-reset cycle is dropped
  // because the skid input is gated.
  assign o_beat_ready = skid_ready;

  // ===========================================================================
  // Write admission
  // ===========================================================================
  // Buffer ownership is settled here, two cycles before the store write and
  // the job push, so a CHIRP_END closes its half for the beats behind it.
  logic                      wr_buf_r;
  logic                      scan_owed_r;
  logic                      scan_done;
  logic                      release_buf;
  logic                      release_id;
  logic      [ NUM_BUFS-1:0] full_r;
  logic      [ NUM_BUFS-1:0] full_nxt;
  logic                      accept;
  logic                      job_room;
  logic      [JOB_CNT_W-1:0] job_count;
  logic      [JOB_CNT_W-1:0] tokens_ahead;

  logic                      s1_valid_r;
  logic                      s2_valid_r;
  ing_beat_t                 s1_beat_r;
  ing_beat_t                 s2_beat_r;

  always_comb begin
    tokens_ahead = JOB_CNT_W'(s1_valid_r && s1_beat_r.kind != TOK_DATA) +
        JOB_CNT_W'(s2_valid_r && s2_beat_r.kind != TOK_DATA);
    job_room = job_count + tokens_ahead < JOB_CNT_W'(JOB_DEPTH);

    // A chirp closes only once the scan of the one before is done. A chirp
    // with no DATA beat also waits for its half, because its scan sets the
    // levels of that half.
    if (in_beat.kind == TOK_DATA) begin
      in_ready = !full_r[wr_buf_r];
    end else if (in_beat.kind == TOK_CHIRP_END) begin
      in_ready = job_room && !scan_owed_r && !full_r[wr_buf_r];
    end else begin
      in_ready = job_room;
    end
    accept   = in_valid && in_ready;

    // a closed chirp claims its half until the last read is issued
    full_nxt = full_r;
    if (release_buf) begin
      full_nxt[release_id] = 1'b0;
    end
    if (accept && in_beat.kind == TOK_CHIRP_END) begin
      full_nxt[wr_buf_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      wr_buf_r    <= 1'b0;
      scan_owed_r <= 1'b0;
      full_r      <= '0;
    end else begin
      full_r <= full_nxt;
      if (accept && in_beat.kind == TOK_CHIRP_END) begin
        wr_buf_r    <= !wr_buf_r;
        scan_owed_r <= 1'b1;
      end else if (scan_done) begin
        scan_owed_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Write stage 1: magnitude and frame settings
  // ===========================================================================
  logic                           s1_buf_r;
  logic [  NUM_RX-1:0][MAG_W-1:0] s1_mag_r;
  logic                           s1_enable_r;
  logic [FACTOR_W-1:0]            s1_factor_r;
  logic [   GAP_W-1:0]            s1_gap_r;
  logic [    NS_W-1:0]            s1_samples_r;
  logic [  NUM_RX-1:0][MAG_W-1:0] in_mag;

  always_comb begin
    for (int r = 0; r < NUM_RX; r++) begin
      in_mag[r] = magnitude(in_beat.data[r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_beat_r    <= in_beat;
    s1_buf_r     <= wr_buf_r;
    s1_mag_r     <= in_mag;
    s1_enable_r  <= itfm_enable[in_beat.tag];
    s1_factor_r  <= itfm_factor[in_beat.tag];
    s1_gap_r     <= itfm_whole[in_beat.tag];
    s1_samples_r <= i_ctx[in_beat.tag].cfg.n_samples;
  end

  // ===========================================================================
  // Write stage 2: level codes, store write and job push
  // ===========================================================================
  logic                                s2_buf_r;
  logic [      NUM_RX-1:0][CODE_W-1:0] s2_code_r;
  logic                                s2_enable_r;
  logic [    FACTOR_W-1:0]             s2_factor_r;
  logic [       GAP_W-1:0]             s2_gap_r;
  logic [        NS_W-1:0]             s2_samples_r;

  logic                                s2_sample;
  logic                                s2_counted;
  logic                                s2_chirp_end;
  logic                                s2_frame_end;

  logic                                job_push;
  job_t                                job_in;
  logic                                store_write;
  logic [STORE_ADDR_W-1:0]             store_waddr;

  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_beat_r    <= s1_beat_r;
    s2_buf_r     <= s1_buf_r;
    s2_enable_r  <= s1_enable_r;
    s2_factor_r  <= s1_factor_r;
    s2_gap_r     <= s1_gap_r;
    s2_samples_r <= s1_samples_r;
    for (int r = 0; r < NUM_RX; r++) begin
      s2_code_r[r] <= level_code(s1_mag_r[r]);
    end
  end

  always_comb begin
    s2_sample    = s2_valid_r && s2_beat_r.kind == TOK_DATA;
    s2_counted   = s2_sample && s2_beat_r.index < s2_samples_r;
    s2_chirp_end = s2_valid_r && s2_beat_r.kind == TOK_CHIRP_END;
    s2_frame_end = s2_valid_r && s2_beat_r.kind == TOK_FRAME_END;
  end

  // ===========================================================================
  // Chirp levels
  // ===========================================================================
  logic [NUM_BUFS-1:0]                           level_ready;
  logic [NUM_BUFS-1:0]                           level_enable;
  logic [NUM_BUFS-1:0][NUM_RX-1:0]               level_whole;
  logic [NUM_BUFS-1:0][NUM_RX-1:0][THRESH_W-1:0] level_thresh;

  tdbs_itfm_track #(
      .NUM_RX  (NUM_RX),
      .NUM_BUFS(NUM_BUFS),
      .CODE_W  (CODE_W),
      .COUNT_W (NS_W),
      .FACTOR_W(FACTOR_W),
      .GAP_W   (GAP_W)
  ) u_track (
      .i_clk         (i_clk),
      .i_rst_n       (core_rst_n),
      .i_sample      (s2_counted),
      .i_bank        (s2_buf_r),
      .i_code        (s2_code_r),
      .i_chirp_end   (s2_chirp_end),
      .i_zero        (s2_beat_r.zero),
      .i_frame_end   (s2_frame_end),
      .i_enable      (s2_enable_r),
      .i_factor      (s2_factor_r),
      .i_gap         (s2_gap_r),
      .i_release     (release_buf),
      .i_release_bank(release_id),
      .o_done        (scan_done),
      .o_ready       (level_ready),
      .o_enable      (level_enable),
      .o_whole       (level_whole),
      .o_thresh      (level_thresh)
  );

  always_comb begin
    job_in        = '0;
    job_in.kind   = s2_beat_r.kind;
    job_in.tag    = s2_beat_r.tag;
    job_in.loop   = s2_beat_r.loop;
    job_in.tx     = s2_beat_r.tx;
    job_in.buffer = s2_buf_r;
    job_in.zero   = s2_beat_r.zero;
    job_in.rx_sat = s2_beat_r.rx_sat;
    job_in.drop   = s2_beat_r.drop;
    job_in.count  = s2_beat_r.index;

    store_write   = s2_sample;
    store_waddr   = {s2_buf_r, s2_beat_r.index[IDX_W-1:0]};
    job_push      = s2_valid_r && s2_beat_r.kind != TOK_DATA;
  end

  // ===========================================================================
  // Read side
  // ===========================================================================
  tdbs_itfm_read u_read (
      .i_clk         (i_clk),
      .i_rst_n       (core_rst_n),
      .i_ctx         (i_ctx),
      .i_dilate      (itfm_dilate),
      .i_job_push    (job_push),
      .i_job         (job_in),
      .o_job_count   (job_count),
      .i_store_write (store_write),
      .i_store_waddr (store_waddr),
      .i_store_wdata (s2_beat_r.data),
      .i_closed      (full_r),
      .i_level_ready (level_ready),
      .i_level_enable(level_enable),
      .i_level_whole (level_whole),
      .i_level_thresh(level_thresh),
      .o_release     (release_buf),
      .o_release_bank(release_id),
      .o_smp_valid   (o_smp_valid),
      .i_smp_ready   (i_smp_ready),
      .o_smp         (o_smp)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
                   accept && in_beat.kind == TOK_DATA |-> in_beat.index < NS_W'(MAX_NS));

  // beats and chirp ends are admitted only into an open half
  a_admit_open :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
                   accept && in_beat.kind inside {TOK_DATA, TOK_CHIRP_END} |-> !full_r[wr_buf_r]);
`endif

endmodule
