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
  localparam int unsigned WORD_W = CPLX_W;
  localparam int unsigned STORE_DEPTH = NUM_BUFS * MAX_NS;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int unsigned IDX_W = $clog2(MAX_NS);
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned JOB_CNT_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 26;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned MAG_W = SAMPLE_W;
  localparam int unsigned CODE_W = 6;
  localparam int unsigned FACTOR_W = 8;
  localparam int unsigned GAP_W = 4;
  localparam int unsigned DILATE_W = 2;
  localparam int unsigned THRESH_W = FACTOR_W + 4 + (1 << (CODE_W - 2)) - 1;
  localparam int unsigned MARGIN_W = 7;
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

    // a chirp closes only once the scan of the one before is done
    if (in_beat.kind == TOK_DATA) begin
      in_ready = !full_r[wr_buf_r];
    end else if (in_beat.kind == TOK_CHIRP_END) begin
      in_ready = job_room && !scan_owed_r;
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

  // quarter-octave level: 4 times the leading-one position plus the two bits below it
  function automatic logic [CODE_W-1:0] level_code(input logic [MAG_W-1:0] mag);
    logic [MAG_W+1:0] scaled;
    level_code = '0;
    scaled     = {mag, 2'b0};
    for (int b = 1; b < MAG_W; b++) begin
      if (mag[b]) begin
        level_code = {(CODE_W - 2)'(b), scaled[b+:2]};
      end
    end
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
  logic                                job_ready;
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
  logic                    p1_enable_r;
  logic [    THRESH_W-1:0] p1_thresh_r;

  logic [      NUM_RX-1:0] store_ren;
  logic [STORE_ADDR_W-1:0] store_raddr;
  logic [      WORD_W-1:0] store_rdata      [NUM_RX];

  always_comb begin
    job_samples = i_ctx[job.tag].cfg.n_samples;
    job_ntx = i_ctx[job.tag].cfg.n_tx;
    deliver = o_smp_valid && i_smp_ready;
    credit = pending_r < OUT_CNT_W'(OUT_DEPTH);
    issue = job_valid && credit && (job.kind != TOK_CHIRP_END || level_ready[job.buffer]);
    last_sample = rd_index_r == job_samples - 1'b1;
    pending_nxt = pending_r + OUT_CNT_W'(issue) - OUT_CNT_W'(deliver);

    // position of the next token of a MISSING run
    tok_loop = miss_started_r ? miss_loop_r : job.loop;
    tok_tx = miss_started_r ? miss_tx_r : job.tx;

    rd_rx_nxt = rd_rx_r;
    rd_index_nxt = rd_index_r;
    miss_loop_nxt = miss_loop_r;
    miss_tx_nxt = miss_tx_r;
    miss_done_nxt = miss_done_r;
    miss_started_nxt = miss_started_r;
    job_pop = 1'b0;
    release_buf = 1'b0;
    release_id = job.buffer;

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
    p1_whole_r     <= level_whole[job.buffer][rd_rx_r];
    p1_enable_r    <= level_enable[job.buffer];
    p1_thresh_r    <= level_thresh[job.buffer][rd_rx_r];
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
    assign store_wdata[r] = s2_beat_r.data[r];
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
  logic [  WORD_W-1:0] word;
  logic                p2_valid_r;
  smp_t                p2_smp_r;
  logic                p2_zero_r;
  logic                p2_weigh_r;
  logic                p2_whole_r;
  logic                p2_enable_r;
  logic [THRESH_W-1:0] p2_thresh_r;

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
    p2_smp_r.sample <= word;
    p2_zero_r       <= p1_zero_r;
    p2_weigh_r      <= p1_weigh_r;
    p2_whole_r      <= p1_whole_r;
    p2_enable_r     <= p1_enable_r;
    p2_thresh_r     <= p1_thresh_r;
  end

  // ===========================================================================
  // Burst flag
  // ===========================================================================
  logic                p3_valid_r;
  smp_t                p3_smp_r;
  logic                p3_zero_r;
  logic                p3_weigh_r;
  logic                p3_whole_r;
  logic                p3_enable_r;
  logic [THRESH_W-1:0] p3_thresh_r;
  logic [   MAG_W-1:0] p3_mag_r;
  logic                p3_flag;

  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      p3_valid_r <= 1'b0;
    end else begin
      p3_valid_r <= p2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    p3_smp_r    <= p2_smp_r;
    p3_zero_r   <= p2_zero_r;
    p3_weigh_r  <= p2_weigh_r;
    p3_whole_r  <= p2_whole_r;
    p3_enable_r <= p2_enable_r;
    p3_thresh_r <= p2_thresh_r;
    p3_mag_r    <= magnitude(p2_smp_r.sample);
  end

  assign p3_flag = p3_enable_r && THRESH_W'({p3_mag_r, MARGIN_W'(0)}) > p3_thresh_r;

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
      .i_valid (p3_valid_r),
      .i_smp   (p3_smp_r),
      .i_flag  (p3_flag),
      .i_zero  (p3_zero_r),
      .i_weigh (p3_weigh_r),
      .i_whole (p3_whole_r),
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
