// =============================================================================
// tdbs_cube_wr.sv : cube writer input, chirp staging and jobs
// =============================================================================

module tdbs_cube_wr
  import tdbs_pkg::*;
  import tdbs_cube_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  ctx_t    [NUM_CTX-1:0] i_ctx,
    input  logic                  i_soft_reset,
    input  logic                  i_bin_valid,
    output logic                  o_bin_ready,
    input  rbin_t                 i_bin,
    output logic                  o_wr_aw_valid,
    input  logic                  i_wr_aw_ready,
    output dma_aw_t               o_wr_aw,
    output logic                  o_wr_w_valid,
    input  logic                  i_wr_w_ready,
    output dma_w_t                o_wr_w,
    input  logic                  i_wr_b_valid,
    input  logic    [        1:0] i_wr_b_resp,
    output logic                  o_cube_done_valid,
    output logic    [  TAG_W-1:0] o_cube_done_tag,
    output logic                  o_cube_done_err,
    input  logic                  i_map_buf,
    input  logic    [ PAIR_W-1:0] i_map_pair,
    output logic    [ MAX_TX-1:0] o_map_written
);

  localparam int unsigned STAGE_WORD_W = LANES * CPLX_W;
  localparam int unsigned STAGE_DEPTH = GROUP_SLOTS * SLOT_WORDS;
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_DEPTH);
  localparam int unsigned JOB_DEPTH = 16;
  localparam int unsigned JOB_CNT_W = $clog2(JOB_DEPTH + 1);

  // ===========================================================================
  // Input skid
  // ===========================================================================
  logic  in_valid;
  logic  in_ready;
  rbin_t in;

  tdbs_skid #(
      .WIDTH($bits(rbin_t))
  ) u_in_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_bin_valid),
      .o_ready(o_bin_ready),
      .i_data (i_bin),
      .o_valid(in_valid),
      .i_ready(in_ready),
      .o_data (in)
  );

  // ===========================================================================
  // Input state
  // ===========================================================================
  logic                                                  frame_open_r;
  logic                                                  frame_open_nxt;
  logic                                                  in_chirp_r;
  logic                                                  in_chirp_nxt;
  logic       [   SLOT_W-1:0]                            chirp_slot_r;
  logic       [   SLOT_W-1:0]                            chirp_slot_nxt;
  logic       [   MAX_TX-1:0]                            even_known_r;
  logic       [   MAX_TX-1:0]                            even_known_nxt;
  logic       [   MAX_TX-1:0]                            even_valid_r;
  logic       [   MAX_TX-1:0]                            even_valid_nxt;
  logic       [   MAX_TX-1:0][   SLOT_W-1:0]             even_slot_r;
  logic       [   MAX_TX-1:0][   SLOT_W-1:0]             even_slot_nxt;
  logic       [   MAX_TX-1:0][   PAIR_W-1:0]             even_pair_r;
  logic       [   MAX_TX-1:0][   PAIR_W-1:0]             even_pair_nxt;
  logic       [    SLOTS-1:0]                            slot_used_r;
  logic       [    SLOTS-1:0]                            slot_used_nxt;
  logic       [          1:0][MAX_PAIRS-1:0][MAX_TX-1:0] map_r;
  logic       [          1:0][MAX_PAIRS-1:0][MAX_TX-1:0] map_nxt;

  // MISSING run position
  logic                                                  run_active_r;
  logic                                                  run_active_nxt;
  logic       [   LOOP_W-1:0]                            run_loop_r;
  logic       [   LOOP_W-1:0]                            run_loop_nxt;
  logic       [     TX_W-1:0]                            run_tx_r;
  logic       [     TX_W-1:0]                            run_tx_nxt;
  logic       [     TX_W-1:0]                            run_done_r;
  logic       [     TX_W-1:0]                            run_done_nxt;
  logic       [     TX_W-1:0]                            run_next;
  logic       [     NS_W-1:0]                            run_count;
  logic                                                  run_final;
  logic       [   LOOP_W-1:0]                            pos_loop;
  logic       [     TX_W-1:0]                            pos_tx;

  // frame lookups
  logic                                                  in_buf;
  logic       [    NTX_W-1:0]                            in_ntx;
  logic       [     NL_W-1:0]                            in_last_loop;
  logic       [   PAIR_W-1:0]                            in_pair;
  logic                                                  in_odd;
  logic                                                  in_last_even;
  logic       [     TX_W-1:0]                            in_tx;

  // slot allocation
  logic                                                  slot_free_any;
  logic       [   SLOT_W-1:0]                            slot_free;

  // decode
  logic                                                  is_data;
  logic                                                  is_missing;
  logic                                                  is_frame_end;
  logic                                                  chirp_start;
  logic                                                  chirp_close;
  logic       [   SLOT_W-1:0]                            cur_slot;
  logic                                                  pair_known;
  logic                                                  pair_written;
  logic                                                  flush_any;
  logic       [     TX_W-1:0]                            flush_tx;
  logic                                                  accept;

  // staging gather
  logic                                                  stage_put;
  logic       [   LANE_W-1:0]                            gather_pos;
  logic       [   LANE_W-1:0]                            gather_count_r;
  logic       [   LANE_W-1:0]                            gather_count_nxt;
  stage_pos_t                                            in_pos;

  // job queue
  logic       [JOB_CNT_W-1:0]                            job_count;
  logic                                                  job_push;
  job_t                                                  job_in;
  logic                                                  job_in_ready;
  logic                                                  job_valid;
  logic                                                  job_pop;
  job_t                                                  job_out;

  // engine slot release
  logic       [    SLOTS-1:0]                            release_mask;
  logic       [    SLOTS-1:0]                            active_mask;

  always_comb begin
    slot_free_any = 1'b0;
    slot_free     = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_used_r[s]) begin
        slot_free_any = 1'b1;
        slot_free     = SLOT_W'(s);
      end
    end
  end

  always_comb begin
    flush_any = 1'b0;
    flush_tx  = '0;
    for (int t = MAX_TX - 1; t >= 0; t--) begin
      if (even_known_r[t] && even_valid_r[t]) begin
        flush_any = 1'b1;
        flush_tx  = TX_W'(t);
      end
    end
  end

  // ===========================================================================
  // Input decode
  // ===========================================================================
  // A MISSING run changes the pair state only at the first position of each
  // TX, after which no TX has an even chirp waiting. Its first min(count, N_tx)
  // positions are taken one a cycle and the rest are skipped.
  always_comb begin
    pos_loop     = run_active_r ? run_loop_r : in.loop;
    pos_tx       = run_active_r ? run_tx_r : in.tx;
    run_count    = in.sample[NS_W-1:0];
    run_next     = run_done_r + 1'b1;

    in_buf       = i_ctx[in.tag].cube_buf;
    in_ntx       = i_ctx[in.tag].cfg.n_tx;
    in_last_loop = i_ctx[in.tag].cfg.n_loops - 1'b1;
    in_pair      = pos_loop[LOOP_W-1:1];
    in_odd       = pos_loop[0];
    in_last_even = !in_odd && NL_W'(pos_loop) == in_last_loop;
    in_tx        = pos_tx;
    in_pos       = stage_pos(in.bin, i_ctx[in.tag].log2_nr);
    run_final    = NS_W'(run_next) >= run_count || NTX_W'(run_next) >= in_ntx;

    is_data      = in.kind == TOK_DATA;
    is_missing   = in.kind == TOK_MISSING;
    is_frame_end = in.kind == TOK_FRAME_END;
    chirp_start  = is_data && !in_chirp_r;
    chirp_close  = is_data && in.last && in.rx == RX_W'(NUM_RX - 1);
    cur_slot     = chirp_start ? slot_free : chirp_slot_r;

    // The odd chirp or the padding loop completes a pair
    pair_known   = (chirp_close || is_missing) && (in_odd || in_last_even);
    pair_written = chirp_close || (in_odd && even_known_r[in_tx] && even_valid_r[in_tx]);

    job_push     = 1'b0;
    job_in       = '0;
    job_in.tag   = in.tag;
    if (i_soft_reset) begin
      accept = in_valid;
    end else if (is_frame_end) begin
      // Pending even chirps go out one per cycle ahead of the marker
      if (flush_any) begin
        accept            = 1'b0;
        job_push          = in_valid && job_in_ready;
        job_in.pair       = even_pair_r[flush_tx];
        job_in.tx         = flush_tx;
        job_in.even_valid = 1'b1;
        job_in.even_slot  = even_slot_r[flush_tx];
      end else begin
        accept        = in_valid && job_in_ready;
        job_push      = accept;
        job_in.marker = 1'b1;
      end
    end else if (is_data) begin
      accept = in_valid && (!chirp_start || slot_free_any) &&
          (!(pair_known && pair_written) || job_in_ready);
      job_push = accept && pair_known && pair_written;
      job_in.pair = in_pair;
      job_in.tx = in_tx;
      job_in.even_valid = in_odd ? even_known_r[in_tx] && even_valid_r[in_tx] : 1'b1;
      job_in.even_slot = in_odd ? even_slot_r[in_tx] : cur_slot;
      job_in.odd_valid = in_odd;
      job_in.odd_slot = cur_slot;
    end else if (is_missing) begin
      accept            = in_valid && (!(pair_known && pair_written) || job_in_ready);
      job_push          = accept && pair_known && pair_written;
      job_in.pair       = in_pair;
      job_in.tx         = in_tx;
      job_in.even_valid = 1'b1;
      job_in.even_slot  = even_slot_r[in_tx];
    end else begin
      accept = in_valid;
    end
  end

  // ===========================================================================
  // Input state update
  // ===========================================================================
  always_comb begin
    frame_open_nxt   = frame_open_r;
    in_chirp_nxt     = in_chirp_r;
    chirp_slot_nxt   = chirp_slot_r;
    even_known_nxt   = even_known_r;
    even_valid_nxt   = even_valid_r;
    even_slot_nxt    = even_slot_r;
    even_pair_nxt    = even_pair_r;
    slot_used_nxt    = slot_used_r & ~release_mask;
    map_nxt          = map_r;
    stage_put        = 1'b0;
    gather_pos       = chirp_start ? '0 : gather_count_r;
    gather_count_nxt = gather_count_r;

    if (i_soft_reset) begin
      frame_open_nxt = 1'b0;
      in_chirp_nxt   = 1'b0;
      even_known_nxt = '0;
      even_valid_nxt = '0;
      slot_used_nxt  = active_mask & ~release_mask;
    end else begin
      // pair map of a new frame
      if (accept && !frame_open_r) begin
        map_nxt[in_buf] = '0;
      end
      if (accept) begin
        frame_open_nxt = !is_frame_end;
      end

      // staging
      if (accept && is_data) begin
        stage_put        = 1'b1;
        gather_count_nxt = gather_pos + 1'b1;
        if (chirp_start) begin
          slot_used_nxt[slot_free] = 1'b1;
          chirp_slot_nxt           = slot_free;
          in_chirp_nxt             = 1'b1;
        end
        if (chirp_close) begin
          in_chirp_nxt = 1'b0;
        end
      end

      // pair tracking
      if (accept && (chirp_close || is_missing)) begin
        if (in_odd) begin
          even_known_nxt[in_tx] = 1'b0;
        end else if (!in_last_even) begin
          even_known_nxt[in_tx] = 1'b1;
          even_valid_nxt[in_tx] = chirp_close;
          even_slot_nxt[in_tx]  = cur_slot;
          even_pair_nxt[in_tx]  = in_pair;
        end
        if (pair_known && pair_written) begin
          map_nxt[in_buf][in_pair][in_tx] = 1'b1;
        end
      end

      // frame end
      if (is_frame_end && in_valid && flush_any && job_in_ready) begin
        even_known_nxt[flush_tx] = 1'b0;
        map_nxt[in_buf][even_pair_r[flush_tx]][flush_tx] = 1'b1;
      end
      if (accept && is_frame_end) begin
        even_known_nxt = '0;
        even_valid_nxt = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_open_r <= 1'b0;
      in_chirp_r <= 1'b0;
      chirp_slot_r <= '0;
      even_known_r <= '0;
      even_valid_r <= '0;
      slot_used_r <= '0;
      gather_count_r <= '0;
    end else begin
      gather_count_r <= gather_count_nxt;
      frame_open_r <= frame_open_nxt;
      in_chirp_r <= in_chirp_nxt;
      chirp_slot_r <= chirp_slot_nxt;
      even_known_r <= even_known_nxt;
      even_valid_r <= even_valid_nxt;
      slot_used_r <= slot_used_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    even_slot_r <= even_slot_nxt;
    even_pair_r <= even_pair_nxt;
    map_r       <= map_nxt;
  end

  // run position
  always_comb begin
    run_active_nxt = run_active_r;
    run_loop_nxt   = run_loop_r;
    run_tx_nxt     = run_tx_r;
    run_done_nxt   = run_done_r;
    if (i_soft_reset) begin
      run_active_nxt = 1'b0;
      run_done_nxt   = '0;
    end else if (accept && is_missing) begin
      run_active_nxt = !run_final;
      run_done_nxt   = run_final ? '0 : run_next;
      if (NTX_W'(pos_tx + 1'b1) >= in_ntx) begin
        run_tx_nxt   = '0;
        run_loop_nxt = pos_loop + 1'b1;
      end else begin
        run_tx_nxt   = pos_tx + 1'b1;
        run_loop_nxt = pos_loop;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_active_r <= 1'b0;
      run_done_r   <= '0;
    end else begin
      run_active_r <= run_active_nxt;
      run_done_r   <= run_done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    run_loop_r <= run_loop_nxt;
    run_tx_r   <= run_tx_nxt;
  end

  assign in_ready      = accept && (!is_missing || run_final || i_soft_reset);
  assign o_map_written = map_r[i_map_buf][i_map_pair];

  // ===========================================================================
  // Staging RAMs
  // ===========================================================================
  // One one-port RAM per RX and group of four slots. The chirp being
  // staged never shares a slot with a job, and a full word goes in the cycle
  // after its eighth sample, when a read of the same group waits one cycle.
  logic       [      LANES-1:0][CPLX_W-1:0]                   gather_r;
  logic                                                       wr_pending_r;
  logic       [       RX_W-1:0]                               wr_rx_r;
  logic       [     SLOT_W-1:0]                               wr_slot_r;
  logic       [WORD_ADDR_W-1:0]                               wr_word_r;

  logic                                                       stage_ren;
  logic       [     SLOT_W-1:0]                               stage_rslot;
  stage_pos_t                                                 stage_rpos;
  logic       [    GROUP_W-1:0]                               rd_group_r;
  logic       [     LANE_W-1:0]                               rd_lane_r;
  logic       [     NUM_RX-1:0][GROUPS-1:0][STAGE_WORD_W-1:0] stage_word;
  logic       [     NUM_RX-1:0][CPLX_W-1:0]                   stage_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pending_r <= 1'b0;
    end else begin
      wr_pending_r <= stage_put && gather_pos == LANE_W'(LANES - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_put) begin
      gather_r[in_pos.lane] <= in.sample;
      wr_rx_r               <= in.rx;
      wr_slot_r             <= cur_slot;
      wr_word_r             <= in_pos.word;
    end
    if (stage_ren) begin
      rd_group_r <= GROUP_W'(stage_rslot >> $clog2(GROUP_SLOTS));
      rd_lane_r  <= stage_rpos.lane;
    end
  end

  for (genvar r = 0; r < NUM_RX; r++) begin : g_rx
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      logic                    write;
      logic                    read;
      logic [STAGE_ADDR_W-1:0] addr;

      assign write = wr_pending_r && wr_rx_r == RX_W'(r) &&
          wr_slot_r[SLOT_W-1-:GROUP_W] == GROUP_W'(g);
      assign read = stage_ren && stage_rslot[SLOT_W-1-:GROUP_W] == GROUP_W'(g);
      assign addr = write ? {wr_slot_r[1:0], wr_word_r} : {stage_rslot[1:0], stage_rpos.word};

      tdbs_ram_sp #(
          .DEPTH(STAGE_DEPTH),
          .WIDTH(STAGE_WORD_W)
      ) u_stage (
          .i_clk  (i_clk),
          .i_en   (write || read),
          .i_we   (write),
          .i_addr (addr),
          .i_wdata(gather_r),
          .o_rdata(stage_word[r][g])
      );
    end

    assign stage_rdata[r] = stage_word[r][rd_group_r][rd_lane_r*CPLX_W+:CPLX_W];
  end

  // ===========================================================================
  // Job queue
  // ===========================================================================
  tdbs_fifo #(
      .WIDTH($bits(job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(job_push),
      .o_ready(job_in_ready),
      .i_data (job_in),
      .o_valid(job_valid),
      .i_ready(job_pop),
      .o_data (job_out),
      .o_count(job_count)
  );

  // Jobs queued at a soft reset are dropped by the write-out, also after the
  // soft reset ends, because their slots are free again
  logic [JOB_CNT_W-1:0] stale_jobs_r;
  logic [JOB_CNT_W-1:0] stale_jobs_nxt;
  logic                 job_stale;

  always_comb begin
    if (i_soft_reset) begin
      stale_jobs_nxt = job_count - JOB_CNT_W'(job_pop);
    end else begin
      stale_jobs_nxt = stale_jobs_r - JOB_CNT_W'(job_stale && job_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_jobs_r <= '0;
    end else begin
      stale_jobs_r <= stale_jobs_nxt;
    end
  end

  assign job_stale = stale_jobs_r != '0;

  // ===========================================================================
  // Write-out and AXI write port
  // ===========================================================================
  tdbs_cube_wr_out u_out (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ctx            (i_ctx),
      .i_soft_reset     (i_soft_reset),
      .i_job_valid      (job_valid),
      .i_job            (job_out),
      .i_job_stale      (job_stale),
      .o_job_pop        (job_pop),
      .i_wr_pending     (wr_pending_r),
      .i_wr_group       (wr_slot_r[SLOT_W-1-:GROUP_W]),
      .o_stage_ren      (stage_ren),
      .o_stage_rslot    (stage_rslot),
      .o_stage_rpos     (stage_rpos),
      .i_stage_rdata    (stage_rdata),
      .o_release_mask   (release_mask),
      .o_active_mask    (active_mask),
      .o_wr_aw_valid    (o_wr_aw_valid),
      .i_wr_aw_ready    (i_wr_aw_ready),
      .o_wr_aw          (o_wr_aw),
      .o_wr_w_valid     (o_wr_w_valid),
      .i_wr_w_ready     (i_wr_w_ready),
      .o_wr_w           (o_wr_w),
      .i_wr_b_valid     (i_wr_b_valid),
      .i_wr_b_resp      (i_wr_b_resp),
      .o_cube_done_valid(o_cube_done_valid),
      .o_cube_done_tag  (o_cube_done_tag),
      .o_cube_done_err  (o_cube_done_err)
  );

  // The drop flag
  logic unused_inputs;
  assign unused_inputs = in.drop;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS

  a_slot_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && chirp_start && !i_soft_reset |-> !slot_used_r[slot_free]);

  a_stage_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && is_data && !chirp_start && !i_soft_reset |-> slot_used_r[chirp_slot_r]);

  a_stage_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_ren |-> slot_used_r[stage_rslot]);

  a_stage_write_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   wr_pending_r && stage_ren |->
                   wr_slot_r[SLOT_W-1-:GROUP_W] != stage_rslot[SLOT_W-1-:GROUP_W]);

  // Eight consecutive bins of a chirp fill one word, one lane each
  logic [WORD_ADDR_W-1:0] gather_word_r;
  logic [      LANES-1:0] gather_lanes_r;

  always_ff @(posedge i_clk) begin
    if (stage_put) begin
      gather_word_r  <= in_pos.word;
      gather_lanes_r <= (gather_pos == '0 ? '0 : gather_lanes_r) | (LANES'(1) << in_pos.lane);
    end
  end

  a_gather_one_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   stage_put && gather_pos != '0 |->
                   in_pos.word == gather_word_r && !gather_lanes_r[in_pos.lane]);

  a_job_slots_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   job_push && !job_in.marker |->
                   (!job_in.even_valid || slot_used_nxt[job_in.even_slot]) &&
                   (!job_in.odd_valid || slot_used_nxt[job_in.odd_slot]));

  a_job_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_push |-> job_in_ready);

  a_frame_end_outside_chirp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   in_valid && !i_soft_reset && !is_data |-> !in_chirp_r);

  logic [TAG_W-1:0] frame_tag_r;

  always_ff @(posedge i_clk) begin
    if (accept && !frame_open_r) begin
      frame_tag_r <= in.tag;
    end
  end

  a_tag_stable_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && frame_open_r && !i_soft_reset |-> in.tag == frame_tag_r);

  // Jobs of an abandoned frame stay at the head of the queue until dropped
  a_stale_jobs_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_jobs_r <= job_count);

  // a run holds its token until its last needed position
  a_run_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   run_active_r && !i_soft_reset |-> in_valid && is_missing);

  a_run_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   in_valid && is_missing && !i_soft_reset |-> run_count != '0);

  a_run_short :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   run_active_r |-> NTX_W'(run_done_r) < in_ntx);

  // skipped positions would find no even chirp waiting
  a_run_skip_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && is_missing && run_final && !i_soft_reset &&
                   NS_W'(run_next) < run_count |-> (even_known_nxt & even_valid_nxt) == '0);

  a_no_job_in_soft_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_soft_reset |-> !job_push);
`endif

endmodule
