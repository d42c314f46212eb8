// =============================================================================
// tdbs_cube_wr.sv : cube writer, chirp staging and pair write-out
// =============================================================================

module tdbs_cube_wr
  import tdbs_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  ctx_t    [          NUM_CTX-1:0] i_ctx,
    input  logic                            i_soft_reset,
    input  logic                            i_bin_valid,
    output logic                            o_bin_ready,
    input  rbin_t                           i_bin,
    output logic                            o_wr_aw_valid,
    input  logic                            i_wr_aw_ready,
    output dma_aw_t                         o_wr_aw,
    output logic                            o_wr_w_valid,
    input  logic                            i_wr_w_ready,
    output dma_w_t                          o_wr_w,
    input  logic                            i_wr_b_valid,
    input  logic    [                  1:0] i_wr_b_resp,
    output logic                            o_cube_done_valid,
    output logic    [            TAG_W-1:0] o_cube_done_tag,
    output logic                            o_cube_done_err,
    input  logic                            i_map_buf,
    input  logic    [$clog2(MAX_PAIRS)-1:0] i_map_pair,
    output logic    [           MAX_TX-1:0] o_map_written
);

  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned LANES = 8;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned STAGE_WORD_W = LANES * CPLX_W;
  localparam int unsigned SLOT_WORDS = MAX_NR / LANES;
  localparam int unsigned WORD_ADDR_W = $clog2(SLOT_WORDS);
  localparam int unsigned GROUP_SLOTS = 4;
  localparam int unsigned GROUPS = SLOTS / GROUP_SLOTS;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned STAGE_DEPTH = GROUP_SLOTS * SLOT_WORDS;
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_DEPTH);
  localparam int unsigned PAIR_W = $clog2(MAX_PAIRS);
  localparam int unsigned JOB_DEPTH = 16;
  localparam int unsigned WQ_DEPTH = 32;
  localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam int unsigned AQ_DEPTH = 4;
  localparam int unsigned DQ_DEPTH = 4;
  localparam int unsigned SEQ_CNT_W = 16;
  localparam int unsigned STRIDE_W = 17;
  localparam int unsigned OFFSET_W = 17;
  localparam logic [WQ_CNT_W-1:0] WQ_BURST = WQ_CNT_W'(BURST_BEATS);
  localparam logic [BEAT_LEN_W-1:0] LAST_BEAT = BEAT_LEN_W'(BURST_BEATS - 1);

  typedef struct packed {
    logic              marker;
    logic [TAG_W-1:0]  tag;
    logic [PAIR_W-1:0] pair;
    logic [TX_W-1:0]   tx;
    logic              even_valid;
    logic [SLOT_W-1:0] even_slot;
    logic              odd_valid;
    logic [SLOT_W-1:0] odd_slot;
  } job_t;

  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [SEQ_CNT_W-1:0] seq;
  } done_t;

  typedef struct packed {
    logic [WORD_ADDR_W-1:0] word;
    logic [LANE_W-1:0]      lane;
  } stage_pos_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SETUP,
    ST_RUN
  } state_e;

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
  logic                                                            frame_open_r;
  logic                                                            frame_open_nxt;
  logic                                                            in_chirp_r;
  logic                                                            in_chirp_nxt;
  logic       [             SLOT_W-1:0]                            chirp_slot_r;
  logic       [             SLOT_W-1:0]                            chirp_slot_nxt;
  logic       [             MAX_TX-1:0]                            even_known_r;
  logic       [             MAX_TX-1:0]                            even_known_nxt;
  logic       [             MAX_TX-1:0]                            even_valid_r;
  logic       [             MAX_TX-1:0]                            even_valid_nxt;
  logic       [             MAX_TX-1:0][   SLOT_W-1:0]             even_slot_r;
  logic       [             MAX_TX-1:0][   SLOT_W-1:0]             even_slot_nxt;
  logic       [             MAX_TX-1:0][   PAIR_W-1:0]             even_pair_r;
  logic       [             MAX_TX-1:0][   PAIR_W-1:0]             even_pair_nxt;
  logic       [              SLOTS-1:0]                            slot_used_r;
  logic       [              SLOTS-1:0]                            slot_used_nxt;
  logic       [                    1:0][MAX_PAIRS-1:0][MAX_TX-1:0] map_r;
  logic       [                    1:0][MAX_PAIRS-1:0][MAX_TX-1:0] map_nxt;

  // frame lookups
  logic                                                            in_buf;
  logic       [               NL_W-1:0]                            in_last_loop;
  logic       [             PAIR_W-1:0]                            in_pair;
  logic                                                            in_odd;
  logic                                                            in_last_even;
  logic       [               TX_W-1:0]                            in_tx;

  // slot allocation
  logic                                                            slot_free_any;
  logic       [             SLOT_W-1:0]                            slot_free;

  // decode
  logic                                                            is_data;
  logic                                                            is_missing;
  logic                                                            is_frame_end;
  logic                                                            chirp_start;
  logic                                                            chirp_close;
  logic       [             SLOT_W-1:0]                            cur_slot;
  logic                                                            pair_known;
  logic                                                            pair_written;
  logic                                                            flush_any;
  logic       [               TX_W-1:0]                            flush_tx;
  logic                                                            accept;

  // staging gather
  logic                                                            stage_put;
  logic       [             LANE_W-1:0]                            gather_pos;
  logic       [             LANE_W-1:0]                            gather_count_r;
  logic       [             LANE_W-1:0]                            gather_count_nxt;
  stage_pos_t                                                      in_pos;

  // job queue
  logic       [$clog2(JOB_DEPTH+1)-1:0]                            job_count;
  logic                                                            job_push;
  job_t                                                            job_in;
  logic                                                            job_in_ready;
  logic                                                            job_valid;
  logic                                                            job_pop;
  job_t                                                            job_out;

  // engine slot release
  logic       [              SLOTS-1:0]                            release_mask;
  logic       [              SLOTS-1:0]                            active_mask;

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

  // Bin b of an N_r-point chirp sits in lane b / (N_r / 8) of word
  // b mod (N_r / 8). The bit-reversed bin order fills one word from eight
  // consecutive bins, so a word is written once, whole.
  function automatic stage_pos_t stage_pos(input logic [BIN_W-1:0] bin,
                                           input logic [LOG2N_W-1:0] log2_nr);
    stage_pos_t pos;
    case (log2_nr)
      LOG2N_W'(7): begin
        pos.word = WORD_ADDR_W'(bin[3:0]);
        pos.lane = bin[6:4];
      end
      LOG2N_W'(8): begin
        pos.word = WORD_ADDR_W'(bin[4:0]);
        pos.lane = bin[7:5];
      end
      default: begin
        pos.word = bin[5:0];
        pos.lane = bin[8:6];
      end
    endcase
    return pos;
  endfunction

  // ===========================================================================
  // Input decode
  // ===========================================================================
  always_comb begin
    in_buf       = i_ctx[in.tag].cube_buf;
    in_last_loop = i_ctx[in.tag].cfg.n_loops - 1'b1;
    in_pair      = in.loop[LOOP_W-1:1];
    in_odd       = in.loop[0];
    in_last_even = !in_odd && NL_W'(in.loop) == in_last_loop;
    in_tx        = in.tx;
    in_pos       = stage_pos(in.bin, i_ctx[in.tag].log2_nr);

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

  assign in_ready      = accept;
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
  logic                                                       stage_stall;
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

  // ===========================================================================
  // Write-out engine
  // ===========================================================================
  state_e                          state_r;
  state_e                          state_nxt;
  job_t                            cur_r;
  job_t                            cur_nxt;
  logic   [        AXI_ADDR_W-1:0] addr_r;
  logic   [        AXI_ADDR_W-1:0] addr_nxt;
  logic   [          STRIDE_W-1:0] stride_r;
  logic   [          STRIDE_W-1:0] stride_nxt;
  logic   [             COL_W-1:0] col_r;
  logic   [             COL_W-1:0] col_nxt;
  logic   [             COL_W-1:0] col_last_r;
  logic   [             COL_W-1:0] col_last_nxt;
  logic   [        BEAT_LEN_W-1:0] beat_r;
  logic   [        BEAT_LEN_W-1:0] beat_nxt;
  logic   [         SEQ_CNT_W-1:0] burst_seq_r;
  logic   [         SEQ_CNT_W-1:0] burst_seq_nxt;
  logic   [          WQ_CNT_W-1:0] wq_space_r;
  logic   [          WQ_CNT_W-1:0] wq_space_nxt;
  logic   [           LOG2N_W-1:0] log2_nr_r;
  logic   [           LOG2N_W-1:0] log2_nr_nxt;

  // setup arithmetic
  logic   [              NL_W-1:0] job_loops;
  logic   [             NTX_W-1:0] job_ntx;
  logic   [           LOG2N_W-1:0] job_log2_nr;
  logic   [        AXI_ADDR_W-1:0] job_base;
  logic   [                   4:0] groups;
  logic   [                   5:0] tiles;
  logic   [                   4:0] tile_group;
  logic   [                   5:0] tile_pair;
  logic   [          OFFSET_W-1:0] pair_offset;

  // issue
  logic                            burst_start;
  logic                            issue;
  logic                            issue_zero;
  logic                            issue_last;
  logic                            rd_valid_r;
  logic                            rd_zero_r;
  logic                            rd_last_r;

  // done queue
  logic                            done_push;
  logic                            done_in_ready;
  done_t                           done_in;
  logic                            done_valid;
  logic                            done_pop;
  done_t                           done_out;

  // address queue
  logic   [$clog2(AQ_DEPTH+1)-1:0] aq_count;
  logic   [$clog2(WQ_DEPTH+1)-1:0] wq_count;
  logic   [$clog2(DQ_DEPTH+1)-1:0] dq_count;
  logic                            aq_push;
  logic                            aq_in_ready;
  logic                            aq_valid;
  logic                            aq_pop;
  logic   [        AXI_ADDR_W-1:0] aq_out;

  // write queue
  logic                            wq_pop;
  logic                            wq_valid;
  logic                            wq_in_ready;
  logic   [        AXI_DATA_W-1:0] wq_in;
  logic   [        AXI_DATA_W-1:0] wq_out;

  function automatic logic [5:0] times_ntx(input logic [4:0] value, input logic [NTX_W-1:0] n_tx);
    logic [5:0] result;
    case (n_tx)
      2'd2:    result = {value, 1'b0};
      2'd3:    result = {value, 1'b0} + 6'(value);
      default: result = 6'(value);
    endcase
    return result;
  endfunction

  always_comb begin
    job_loops = i_ctx[cur_r.tag].cfg.n_loops;
    job_ntx = i_ctx[cur_r.tag].cfg.n_tx;
    job_log2_nr = i_ctx[cur_r.tag].log2_nr;
    job_base    = i_ctx[cur_r.tag].cube_buf ? i_ctx[cur_r.tag].cfg.cube_base1 :
        i_ctx[cur_r.tag].cfg.cube_base0;
    groups = 5'((job_loops + NL_W'(15)) >> 4);
    tiles = times_ntx(groups, job_ntx);
    tile_group = 5'(cur_r.pair >> 3);
    tile_pair = times_ntx(tile_group, job_ntx) + 6'(cur_r.tx);
    pair_offset = OFFSET_W'({tile_pair, cur_r.pair[2:0], 8'h00});
  end

  always_comb begin
    stage_rslot = beat_r[3] ? cur_r.odd_slot : cur_r.even_slot;
    stage_rpos = stage_pos({col_r, beat_r[2:0]}, log2_nr_r);
    stage_stall = wr_pending_r && !(beat_r[3] ? !cur_r.odd_valid : !cur_r.even_valid) &&
        wr_slot_r[SLOT_W-1-:GROUP_W] == stage_rslot[SLOT_W-1-:GROUP_W];
  end

  always_comb begin
    state_nxt     = state_r;
    cur_nxt       = cur_r;
    addr_nxt      = addr_r;
    stride_nxt    = stride_r;
    col_nxt       = col_r;
    col_last_nxt  = col_last_r;
    beat_nxt      = beat_r;
    burst_seq_nxt = burst_seq_r;
    log2_nr_nxt   = log2_nr_r;

    job_pop       = 1'b0;
    done_push     = 1'b0;
    done_in.tag   = job_out.tag;
    done_in.seq   = burst_seq_r;
    burst_start   = 1'b0;
    issue         = 1'b0;
    release_mask  = '0;
    active_mask   = '0;

    if (state_r != ST_IDLE) begin
      active_mask[cur_r.even_slot] = cur_r.even_valid;
      active_mask[cur_r.odd_slot]  = active_mask[cur_r.odd_slot] || cur_r.odd_valid;
    end

    case (state_r)
      ST_IDLE: begin
        if (job_valid) begin
          if (i_soft_reset) begin
            job_pop = 1'b1;
          end else if (job_out.marker) begin
            job_pop   = done_in_ready;
            done_push = done_in_ready;
          end else begin
            job_pop   = 1'b1;
            cur_nxt   = job_out;
            state_nxt = ST_SETUP;
          end
        end
      end

      ST_SETUP: begin
        addr_nxt     = job_base + AXI_ADDR_W'(pair_offset);
        stride_nxt   = STRIDE_W'({tiles, 11'h000});
        col_last_nxt = COL_W'((MAX_NR >> 3) - 1) >> (LOG2N_W'(9) - job_log2_nr);
        col_nxt      = '0;
        beat_nxt     = '0;
        log2_nr_nxt  = job_log2_nr;
        state_nxt    = ST_RUN;
      end

      default: begin
        if (beat_r == '0) begin
          if (i_soft_reset) begin
            release_mask = active_mask;
            state_nxt    = ST_IDLE;
          end else if (wq_space_r >= WQ_BURST && aq_in_ready && !stage_stall) begin
            burst_start   = 1'b1;
            issue         = 1'b1;
            burst_seq_nxt = burst_seq_r + 1'b1;
            beat_nxt      = beat_r + 1'b1;
          end
        end else if (!stage_stall) begin
          issue    = 1'b1;
          beat_nxt = beat_r + 1'b1;
          if (beat_r == LAST_BEAT) begin
            col_nxt  = col_r + 1'b1;
            addr_nxt = addr_r + AXI_ADDR_W'(stride_r);
            if (col_r == col_last_r) begin
              release_mask = active_mask;
              state_nxt    = ST_IDLE;
            end
          end
        end
      end
    endcase

    // staging read of the issued beat
    issue_zero = beat_r[3] ? !cur_r.odd_valid : !cur_r.even_valid;
    issue_last = beat_r == LAST_BEAT;
    stage_ren  = issue && !issue_zero;
    aq_push    = burst_start;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      beat_r      <= '0;
      burst_seq_r <= '0;
      rd_valid_r  <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      beat_r      <= beat_nxt;
      burst_seq_r <= burst_seq_nxt;
      rd_valid_r  <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    cur_r      <= cur_nxt;
    addr_r     <= addr_nxt;
    stride_r   <= stride_nxt;
    col_r      <= col_nxt;
    col_last_r <= col_last_nxt;
    log2_nr_r  <= log2_nr_nxt;
    rd_zero_r  <= issue_zero;
    rd_last_r  <= issue_last;
  end

  // ===========================================================================
  // Address, write and done queues
  // ===========================================================================
  assign wq_in = rd_zero_r ? '0 : stage_rdata;

  tdbs_fifo #(
      .WIDTH(AXI_ADDR_W),
      .DEPTH(AQ_DEPTH)
  ) u_addr_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aq_push),
      .o_ready(aq_in_ready),
      .i_data (addr_r),
      .o_valid(aq_valid),
      .i_ready(aq_pop),
      .o_data (aq_out),
      .o_count(aq_count)
  );

  tdbs_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(WQ_DEPTH)
  ) u_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_valid_r),
      .o_ready(wq_in_ready),
      .i_data (wq_in),
      .o_valid(wq_valid),
      .i_ready(wq_pop),
      .o_data (wq_out),
      .o_count(wq_count)
  );

  tdbs_fifo #(
      .WIDTH($bits(done_t)),
      .DEPTH(DQ_DEPTH)
  ) u_done_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(done_push),
      .o_ready(done_in_ready),
      .i_data (done_in),
      .o_valid(done_valid),
      .i_ready(done_pop),
      .o_data (done_out),
      .o_count(dq_count)
  );

  // ===========================================================================
  // AW, W and B
  // ===========================================================================
  localparam int unsigned CREDIT_W = 3;

  logic [  CREDIT_W-1:0] ready_bursts_r;
  logic [  CREDIT_W-1:0] ready_bursts_nxt;
  logic [  CREDIT_W-1:0] w_credit_r;
  logic [  CREDIT_W-1:0] w_credit_nxt;
  logic [BEAT_LEN_W-1:0] w_beat_r;
  logic [BEAT_LEN_W-1:0] w_beat_nxt;
  logic                  aw_hold_r;
  logic                  w_wait_r;
  logic                  strb_off;
  logic                  strb_off_r;
  logic [ SEQ_CNT_W-1:0] retire_r;
  logic [ SEQ_CNT_W-1:0] retire_nxt;
  logic                  err_r;
  logic                  err_nxt;
  logic                  done_valid_r;
  logic                  done_valid_nxt;
  logic [     TAG_W-1:0] done_tag_r;
  logic                  done_err_r;
  logic                  done_err_nxt;

  logic                  aw_fire;
  logic                  w_fire;
  logic                  w_last;
  logic                  discard;
  logic                  discard_last;
  logic                  b_err;
  logic                  push_last;

  // Valid and payload stay apart from the ready logic below
  assign o_wr_aw_valid = aq_valid && ready_bursts_r != '0 && (!i_soft_reset || aw_hold_r);
  assign o_wr_aw.addr  = aq_out;
  assign o_wr_aw.len   = LAST_BEAT;
  assign w_last        = w_beat_r == LAST_BEAT;
  assign o_wr_w_valid  = wq_valid && w_credit_r != '0;
  assign o_wr_w.data   = wq_out;
  assign o_wr_w.strb   = strb_off ? '0 : '1;
  assign o_wr_w.last   = w_last;

  // Strobes are fixed when a beat is first offered, so a soft reset that
  // begins while the beat waits leaves it unchanged
  assign strb_off      = w_wait_r ? strb_off_r : i_soft_reset;

  always_comb begin
    aw_fire = o_wr_aw_valid && i_wr_aw_ready;
    w_fire = o_wr_w_valid && i_wr_w_ready;

    // Complete bursts whose AW was never raised are dropped on a soft reset
    discard = i_soft_reset && w_credit_r == '0 && ready_bursts_r != '0 && !aw_hold_r && wq_valid;
    discard_last = discard && w_last;

    wq_pop = w_fire || discard;
    aq_pop = aw_fire || discard_last;
    push_last = rd_valid_r && rd_last_r;

    ready_bursts_nxt = ready_bursts_r + CREDIT_W'(push_last) - CREDIT_W'(aw_fire) -
        CREDIT_W'(discard_last);
    w_credit_nxt = w_credit_r + CREDIT_W'(aw_fire) - CREDIT_W'(w_fire && w_last);
    w_beat_nxt = wq_pop ? w_beat_r + 1'b1 : w_beat_r;
    wq_space_nxt = wq_space_r - (burst_start ? WQ_BURST : '0) + WQ_CNT_W'(wq_pop);

    b_err = i_wr_b_valid && i_wr_b_resp != RESP_OKAY;
    retire_nxt = retire_r + SEQ_CNT_W'(i_wr_b_valid) + SEQ_CNT_W'(discard_last);

    // B responses return in order, so every one after the marker is the next frame's
    done_pop = done_valid && (i_soft_reset || done_out.seq == retire_r);
    done_valid_nxt = done_pop && !i_soft_reset;
    done_err_nxt = err_r;
    err_nxt = err_r || b_err;
    if (done_pop) begin
      err_nxt = b_err && !i_soft_reset;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_bursts_r <= '0;
      w_credit_r     <= '0;
      w_beat_r       <= '0;
      wq_space_r     <= WQ_CNT_W'(WQ_DEPTH);
      aw_hold_r      <= 1'b0;
      w_wait_r       <= 1'b0;
      strb_off_r     <= 1'b0;
      retire_r       <= '0;
      err_r          <= 1'b0;
      done_valid_r   <= 1'b0;
    end else begin
      ready_bursts_r <= ready_bursts_nxt;
      w_credit_r     <= w_credit_nxt;
      w_beat_r       <= w_beat_nxt;
      wq_space_r     <= wq_space_nxt;
      aw_hold_r      <= o_wr_aw_valid && !i_wr_aw_ready;
      w_wait_r       <= o_wr_w_valid && !i_wr_w_ready;
      strb_off_r     <= strb_off;
      retire_r       <= retire_nxt;
      err_r          <= err_nxt;
      done_valid_r   <= done_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_pop) begin
      done_tag_r <= done_out.tag;
      done_err_r <= done_err_nxt;
    end
  end

  // Context fields of other units, the drop flag and queue counts
  logic unused_inputs;
  assign unused_inputs = ^{i_ctx, in.drop, job_count, aq_count, wq_count, dq_count, wq_in_ready};

  assign o_cube_done_valid = done_valid_r;
  assign o_cube_done_tag = done_tag_r;
  assign o_cube_done_err = done_err_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wr_aw_valid && !i_wr_aw_ready |=> o_wr_aw_valid && $stable(
      o_wr_aw
  ));

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wr_w_valid && !i_wr_w_ready |=> o_wr_w_valid && $stable(
      o_wr_w
  ));

  a_w_no_bubble :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wr_w_valid && !(i_wr_w_ready && o_wr_w.last) |=> o_wr_w_valid);

  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_w_valid |-> w_credit_r != '0);

  a_aw_full_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_aw_valid |-> ready_bursts_r != '0);

  a_wq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid_r |-> wq_in_ready);

  a_wq_space_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_space_r <= WQ_CNT_W'(WQ_DEPTH));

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

  a_retire_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (burst_seq_r - retire_r) <= SEQ_CNT_W'(2 * MAX_OUTSTANDING + 4));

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
`endif

endmodule
