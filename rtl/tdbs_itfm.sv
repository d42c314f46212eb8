// =============================================================================
// tdbs_itfm.sv : chirp store and interference mitigation
// =============================================================================

// A chirp is written into one half of the store and read out RX by RX once
// its CHIRP_END arrives, while the next chirp fills the other half. Reads are
// issued only against credit in the output queue, so the read pipeline never
// stalls. A MISSING token from ingest stands for a run of positions and is
// expanded here, one token a cycle.
module tdbs_itfm
  import tdbs_pkg::*;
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

  localparam int unsigned NUM_BUFS = 2;
  localparam int unsigned WORD_W = CPLX_W + 1;
  localparam int unsigned STORE_DEPTH = NUM_BUFS * MAX_NS;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int unsigned IDX_W = $clog2(MAX_NS);
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned JOB_CNT_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 24;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned MAG_W = SAMPLE_W;
  localparam int unsigned FACTOR_W = 8;
  localparam int unsigned WHOLE_W = 4;
  localparam int unsigned DILATE_W = 2;
  localparam int unsigned LIMIT_W = NS_W + 4;
  localparam int unsigned BEAT_W = $bits(ing_beat_t);
  localparam int unsigned SMP_W = $bits(smp_t);

  typedef struct packed {
    tok_e              kind;
    logic [TAG_W-1:0]  tag;
    logic [LOOP_W-1:0] loop;
    logic [TX_W-1:0]   tx;
    logic              buffer;
    logic              zero;
    logic [NUM_RX-1:0] rx_sat;
    logic [NUM_RX-1:0] whole;
    logic              drop;
    logic [NS_W-1:0]   count;
  } job_t;

  localparam int unsigned JOB_W = $bits(job_t);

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

  // soft reset consumes and discards
  assign o_beat_ready = skid_ready || i_soft_reset;

  // ===========================================================================
  // Write admission
  // ===========================================================================
  // Buffer ownership is settled here, two cycles before the store write and
  // the job push, so a CHIRP_END closes its half for the beats behind it.
  logic                      wr_buf_r;
  logic      [ NUM_BUFS-1:0] full_r;
  logic      [ NUM_BUFS-1:0] full_nxt;
  logic                      release_buf;
  logic                      release_id;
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

    if (in_beat.kind == TOK_DATA) begin
      in_ready = !full_r[wr_buf_r];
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
      wr_buf_r <= 1'b0;
      full_r   <= '0;
    end else begin
      full_r <= full_nxt;
      if (accept && in_beat.kind == TOK_CHIRP_END) begin
        wr_buf_r <= !wr_buf_r;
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
  logic [ WHOLE_W-1:0]            s1_whole_r;
  logic [    NS_W-1:0]            s1_samples_r;
  logic [  NUM_RX-1:0][MAG_W-1:0] in_mag;

  function automatic logic [MAG_W-1:0] magnitude(input logic [CPLX_W-1:0] value);
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
    logic        [   MAG_W-1:0] abs_re;
    logic        [   MAG_W-1:0] abs_im;
    re     = value[SAMPLE_W-1:0];
    im     = value[CPLX_W-1:SAMPLE_W];
    abs_re = re < 0 ? MAG_W'(-re) : MAG_W'(re);
    abs_im = im < 0 ? MAG_W'(-im) : MAG_W'(im);
    if (abs_re > abs_im) return abs_re + (abs_im >> 1);
    return abs_im + (abs_re >> 1);
  endfunction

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
    s1_whole_r   <= itfm_whole[in_beat.tag];
    s1_samples_r <= i_ctx[in_beat.tag].cfg.n_samples;
  end

  // ===========================================================================
  // Write stage 2: flags, store write and job push
  // ===========================================================================
  logic                               s2_buf_r;
  logic [      NUM_RX-1:0][MAG_W-1:0] s2_mag_r;
  logic                               s2_enable_r;
  logic [    FACTOR_W-1:0]            s2_factor_r;
  logic [     LIMIT_W-1:0]            s2_limit_r;

  logic                               s2_sample;
  logic                               s2_chirp_end;
  logic                               s2_frame_end;
  logic [      NUM_RX-1:0]            flag;
  logic [      NUM_RX-1:0]            whole;

  logic                               job_push;
  logic                               job_ready;
  job_t                               job_in;
  logic                               store_write;
  logic [STORE_ADDR_W-1:0]            store_waddr;

  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_beat_r   <= s1_beat_r;
    s2_buf_r    <= s1_buf_r;
    s2_mag_r    <= s1_mag_r;
    s2_enable_r <= s1_enable_r;
    s2_factor_r <= s1_factor_r;
    s2_limit_r  <= s1_whole_r * s1_samples_r;
  end

  always_comb begin
    s2_sample    = s2_valid_r && s2_beat_r.kind == TOK_DATA;
    s2_chirp_end = s2_valid_r && s2_beat_r.kind == TOK_CHIRP_END;
    s2_frame_end = s2_valid_r && s2_beat_r.kind == TOK_FRAME_END;
  end

  for (genvar r = 0; r < NUM_RX; r++) begin : g_track
    tdbs_itfm_track #(
        .MAG_W   (MAG_W),
        .FACTOR_W(FACTOR_W),
        .COUNT_W (NS_W),
        .LIMIT_W (LIMIT_W)
    ) u_track (
        .i_clk      (i_clk),
        .i_rst_n    (core_rst_n),
        .i_enable   (s2_enable_r),
        .i_factor   (s2_factor_r),
        .i_limit    (s2_limit_r),
        .i_sample   (s2_sample),
        .i_mag      (s2_mag_r[r]),
        .i_chirp_end(s2_chirp_end),
        .i_frame_end(s2_frame_end),
        .o_flag     (flag[r]),
        .o_whole    (whole[r])
    );
  end

  always_comb begin
    job_in        = '0;
    job_in.kind   = s2_beat_r.kind;
    job_in.tag    = s2_beat_r.tag;
    job_in.loop   = s2_beat_r.loop;
    job_in.tx     = s2_beat_r.tx;
    job_in.buffer = s2_buf_r;
    job_in.zero   = s2_beat_r.zero;
    job_in.rx_sat = s2_beat_r.rx_sat;
    job_in.whole  = whole;
    job_in.drop   = s2_beat_r.drop;
    job_in.count  = s2_beat_r.index;

    store_write   = s2_sample;
    store_waddr   = {s2_buf_r, s2_beat_r.index[IDX_W-1:0]};
    job_push      = s2_valid_r && s2_beat_r.kind != TOK_DATA;
  end

  // ===========================================================================
  // Job queue
  // ===========================================================================
  logic             job_valid;
  logic             job_pop;
  logic [JOB_W-1:0] job_rdata;
  job_t             job;

  tdbs_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(core_rst_n),
      .i_valid(job_push),
      .o_ready(job_ready),
      .i_data (job_in),
      .o_valid(job_valid),
      .i_ready(job_pop),
      .o_data (job_rdata),
      .o_count(job_count)
  );

  assign job = job_t'(job_rdata);

  // ===========================================================================
  // Read sequencer
  // ===========================================================================
  // Every issue becomes exactly one output, so one count of issued and not
  // yet delivered items bounds the output queue.
  logic [        RX_W-1:0] rd_rx_r;
  logic [        RX_W-1:0] rd_rx_nxt;
  logic [        NS_W-1:0] rd_index_r;
  logic [        NS_W-1:0] rd_index_nxt;
  logic [      LOOP_W-1:0] miss_loop_r;
  logic [      LOOP_W-1:0] miss_loop_nxt;
  logic [        TX_W-1:0] miss_tx_r;
  logic [        TX_W-1:0] miss_tx_nxt;
  logic [        NS_W-1:0] miss_done_r;
  logic [        NS_W-1:0] miss_done_nxt;
  logic                    miss_started_r;
  logic                    miss_started_nxt;
  logic [   OUT_CNT_W-1:0] pending_r;
  logic [   OUT_CNT_W-1:0] pending_nxt;

  logic                    credit;
  logic                    issue;
  logic                    deliver;
  logic [        NS_W-1:0] job_samples;
  logic [       NTX_W-1:0] job_ntx;
  logic                    last_sample;
  logic [      LOOP_W-1:0] tok_loop;
  logic [        TX_W-1:0] tok_tx;

  // issue stage register (RAM read in flight)
  logic                    p1_valid_r;
  smp_t                    p1_smp_r;
  logic                    p1_zero_r;
  logic                    p1_weigh_r;
  logic                    p1_whole_r;

  logic [      NUM_RX-1:0] store_ren;
  logic [STORE_ADDR_W-1:0] store_raddr;
  logic [      WORD_W-1:0] store_rdata      [NUM_RX];

  always_comb begin
    job_samples      = i_ctx[job.tag].cfg.n_samples;
    job_ntx          = i_ctx[job.tag].cfg.n_tx;
    deliver          = o_smp_valid && i_smp_ready;
    credit           = pending_r < OUT_CNT_W'(OUT_DEPTH);
    issue            = job_valid && credit;
    last_sample      = rd_index_r == job_samples - 1'b1;
    pending_nxt      = pending_r + OUT_CNT_W'(issue) - OUT_CNT_W'(deliver);

    // position of the next token of a MISSING run
    tok_loop         = miss_started_r ? miss_loop_r : job.loop;
    tok_tx           = miss_started_r ? miss_tx_r : job.tx;

    rd_rx_nxt        = rd_rx_r;
    rd_index_nxt     = rd_index_r;
    miss_loop_nxt    = miss_loop_r;
    miss_tx_nxt      = miss_tx_r;
    miss_done_nxt    = miss_done_r;
    miss_started_nxt = miss_started_r;
    job_pop          = 1'b0;
    release_buf      = 1'b0;
    release_id       = job.buffer;

    if (issue) begin
      case (job.kind)
        TOK_CHIRP_END: begin
          if (last_sample) begin
            rd_index_nxt = '0;
            rd_rx_nxt    = rd_rx_r + 1'b1;
            if (rd_rx_r == RX_W'(NUM_RX - 1)) begin
              job_pop     = 1'b1;
              release_buf = 1'b1;
            end
          end else begin
            rd_index_nxt = rd_index_r + 1'b1;
          end
        end
        TOK_MISSING: begin
          miss_started_nxt = 1'b1;
          miss_done_nxt    = miss_done_r + 1'b1;
          if (TX_W'(tok_tx + 1'b1) >= TX_W'(job_ntx)) begin
            miss_tx_nxt   = '0;
            miss_loop_nxt = tok_loop + 1'b1;
          end else begin
            miss_tx_nxt   = tok_tx + 1'b1;
            miss_loop_nxt = tok_loop;
          end
          if (miss_done_r + 1'b1 >= job.count) begin
            job_pop          = 1'b1;
            miss_started_nxt = 1'b0;
            miss_done_nxt    = '0;
          end
        end
        default: begin
          job_pop = 1'b1;
        end
      endcase
    end

    store_ren   = '0;
    store_raddr = {job.buffer, rd_index_r[IDX_W-1:0]};
    if (issue && job.kind == TOK_CHIRP_END) begin
      store_ren[rd_rx_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      rd_rx_r        <= '0;
      rd_index_r     <= '0;
      miss_loop_r    <= '0;
      miss_tx_r      <= '0;
      miss_done_r    <= '0;
      miss_started_r <= 1'b0;
      pending_r      <= '0;
      p1_valid_r     <= 1'b0;
    end else begin
      rd_rx_r        <= rd_rx_nxt;
      rd_index_r     <= rd_index_nxt;
      miss_loop_r    <= miss_loop_nxt;
      miss_tx_r      <= miss_tx_nxt;
      miss_done_r    <= miss_done_nxt;
      miss_started_r <= miss_started_nxt;
      pending_r      <= pending_nxt;
      p1_valid_r     <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_smp_r       <= '0;
    p1_smp_r.kind  <= job.kind == TOK_CHIRP_END ? TOK_DATA : job.kind;
    p1_smp_r.tag   <= job.tag;
    p1_smp_r.loop  <= job.kind == TOK_MISSING ? tok_loop : job.loop;
    p1_smp_r.tx    <= job.kind == TOK_MISSING ? tok_tx : job.tx;
    p1_smp_r.rx    <= job.kind == TOK_CHIRP_END ? rd_rx_r : '0;
    p1_smp_r.index <= job.kind == TOK_CHIRP_END ? rd_index_r : '0;
    p1_smp_r.last  <= job.kind == TOK_CHIRP_END && last_sample;
    p1_smp_r.drop  <= job.kind == TOK_FRAME_END && job.drop;
    p1_zero_r      <= job.zero || job.kind != TOK_CHIRP_END;
    p1_weigh_r     <= job.rx_sat[rd_rx_r];
    p1_whole_r     <= job.whole[rd_rx_r];
  end

  // ===========================================================================
  // Chirp store: one RAM per buffer, all four RX in each word
  // ===========================================================================
  // The buffer being filled is never the one being read, so each buffer
  // needs one port.
  logic [NUM_BUFS-1:0][NUM_RX-1:0][WORD_W-1:0] buf_rdata;
  logic [  NUM_RX-1:0][WORD_W-1:0]             store_wdata;
  logic [NUM_BUFS-1:0]                         buf_wen;
  logic [NUM_BUFS-1:0]                         buf_ren;
  logic                                        rd_buf_r;

  for (genvar r = 0; r < NUM_RX; r++) begin : g_rx_word
    assign store_wdata[r] = {flag[r], s2_beat_r.data[r]};
  end

  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_buf
    assign buf_wen[b] = store_write && store_waddr[STORE_ADDR_W-1] == 1'(b);
    assign buf_ren[b] = |store_ren && store_raddr[STORE_ADDR_W-1] == 1'(b);

    tdbs_ram_sp #(
        .DEPTH(MAX_NS),
        .WIDTH(NUM_RX * WORD_W)
    ) u_buf (
        .i_clk  (i_clk),
        .i_en   (buf_wen[b] || buf_ren[b]),
        .i_we   (buf_wen[b]),
        .i_addr (buf_wen[b] ? store_waddr[IDX_W-1:0] : store_raddr[IDX_W-1:0]),
        .i_wdata(store_wdata),
        .o_rdata(buf_rdata[b])
    );
  end

  always_ff @(posedge i_clk) begin
    if (|store_ren) begin
      rd_buf_r <= store_raddr[STORE_ADDR_W-1];
    end
  end

  for (genvar r = 0; r < NUM_RX; r++) begin : g_rx_read
    assign store_rdata[r] = buf_rdata[rd_buf_r][r];
  end

  // ===========================================================================
  // Read word
  // ===========================================================================
  logic [WORD_W-1:0] word;
  logic              p2_valid_r;
  smp_t              p2_smp_r;
  logic              p2_zero_r;
  logic              p2_weigh_r;
  logic              p2_whole_r;
  logic              p2_flag_r;

  assign word = store_rdata[p1_smp_r.rx];

  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      p2_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p2_smp_r        <= p1_smp_r;
    p2_smp_r.sample <= word[CPLX_W-1:0];
    p2_zero_r       <= p1_zero_r;
    p2_weigh_r      <= p1_weigh_r;
    p2_whole_r      <= p1_whole_r;
    p2_flag_r       <= word[CPLX_W];
  end

  // ===========================================================================
  // Zeroing, taper and clipping weight
  // ===========================================================================
  logic out_valid;
  smp_t out_smp;

  tdbs_itfm_taper #(
      .DILATE_W(DILATE_W)
  ) u_taper (
      .i_clk   (i_clk),
      .i_rst_n (core_rst_n),
      .i_ctx   (i_ctx),
      .i_dilate(itfm_dilate),
      .i_valid (p2_valid_r),
      .i_smp   (p2_smp_r),
      .i_flag  (p2_flag_r),
      .i_zero  (p2_zero_r),
      .i_weigh (p2_weigh_r),
      .i_whole (p2_whole_r),
      .o_valid (out_valid),
      .o_smp   (out_smp)
  );

  // ===========================================================================
  // Output queue
  // ===========================================================================
  logic [    SMP_W-1:0] out_rdata;
  logic                 out_ready;
  logic [OUT_CNT_W-1:0] out_count;

  tdbs_fifo #(
      .WIDTH(SMP_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .i_clk  (i_clk),
      .i_rst_n(core_rst_n),
      .i_valid(out_valid),
      .o_ready(out_ready),
      .i_data (out_smp),
      .o_valid(o_smp_valid),
      .i_ready(i_smp_ready),
      .o_data (out_rdata),
      .o_count(out_count)
  );

  assign o_smp = smp_t'(out_rdata);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_store_one_port :
  assert property (@(posedge i_clk) disable iff (!core_rst_n) (buf_wen & buf_ren) == '0);

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
                   o_smp_valid && !i_smp_ready |=> o_smp_valid && $stable(
      o_smp
  ));

  // credit keeps the output queue from overflowing
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!core_rst_n) out_valid |-> out_ready);

  a_pending_covers_queue :
  assert property (@(posedge i_clk) disable iff (!core_rst_n) out_count <= pending_r);

  a_job_room :
  assert property (@(posedge i_clk) disable iff (!core_rst_n) job_push |-> job_ready);

  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
                   accept && in_beat.kind == TOK_DATA |-> in_beat.index < NS_W'(MAX_NS));

  // reads come only from a closed half, beats are admitted only into an open one
  a_read_closed :
  assert property (@(posedge i_clk) disable iff (!core_rst_n) |store_ren |-> full_r[job.buffer]);

  a_admit_open :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
                   accept && in_beat.kind == TOK_DATA |-> !full_r[wr_buf_r]);

  a_missing_run :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
                   job_push && s2_beat_r.kind == TOK_MISSING |-> s2_beat_r.index != '0);
`endif

endmodule
