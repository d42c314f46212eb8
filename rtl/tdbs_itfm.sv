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

  localparam int unsigned NUM_BUFS = 2;
  localparam int unsigned WORD_W = CPLX_W + 1;
  localparam int unsigned STORE_DEPTH = NUM_BUFS * MAX_NS;
  localparam int unsigned STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int unsigned IDX_W = $clog2(MAX_NS);
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned PROD_W = SAMPLE_W + WEIGHT_W + 1;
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

  // soft reset consumes and discards
  assign o_beat_ready = skid_ready || i_soft_reset;

  // ===========================================================================
  // Write side
  // ===========================================================================
  logic                    wr_buf_r;
  logic [    NUM_BUFS-1:0] full_r;
  logic [    NUM_BUFS-1:0] full_nxt;
  logic                    release_buf;
  logic                    release_id;

  logic                    job_push;
  logic                    job_ready;
  job_t                    job_in;
  logic                    store_write;
  logic [STORE_ADDR_W-1:0] store_waddr;

  always_comb begin
    job_in        = '0;
    job_in.kind   = in_beat.kind;
    job_in.tag    = in_beat.tag;
    job_in.loop   = in_beat.loop;
    job_in.tx     = in_beat.tx;
    job_in.buffer = wr_buf_r;
    job_in.zero   = in_beat.zero;
    job_in.rx_sat = in_beat.rx_sat;
    job_in.drop   = in_beat.drop;
    job_in.count  = in_beat.index;

    if (in_beat.kind == TOK_DATA) begin
      in_ready = !full_r[wr_buf_r];
    end else begin
      in_ready = job_ready;
    end
    store_write = in_valid && in_beat.kind == TOK_DATA && !full_r[wr_buf_r];
    store_waddr = {wr_buf_r, in_beat.index[IDX_W-1:0]};
    job_push    = in_valid && in_beat.kind != TOK_DATA && job_ready;

    // a closed chirp claims its half until the last read is issued
    full_nxt    = full_r;
    if (release_buf) begin
      full_nxt[release_id] = 1'b0;
    end
    if (job_push && in_beat.kind == TOK_CHIRP_END) begin
      full_nxt[wr_buf_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      wr_buf_r <= 1'b0;
      full_r   <= '0;
    end else begin
      full_r <= full_nxt;
      if (job_push && in_beat.kind == TOK_CHIRP_END) begin
        wr_buf_r <= !wr_buf_r;
      end
    end
  end

  // ===========================================================================
  // Job queue
  // ===========================================================================
  logic                           job_valid;
  logic                           job_pop;
  logic [              JOB_W-1:0] job_rdata;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;
  job_t                           job;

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

  logic [   OUT_CNT_W-1:0] out_count;
  logic [             2:0] in_flight;
  logic                    credit;
  logic                    issue;
  logic [        NS_W-1:0] job_samples;
  logic [       NTX_W-1:0] job_ntx;
  logic [    WEIGHT_W-1:0] job_weight;
  logic                    last_sample;
  logic [      LOOP_W-1:0] tok_loop;
  logic [        TX_W-1:0] tok_tx;

  // issue stage register (RAM read in flight)
  logic                    p1_valid_r;
  smp_t                    p1_smp_r;
  logic                    p1_zero_r;
  logic                    p1_weigh_r;
  logic [    WEIGHT_W-1:0] p1_weight_r;
  logic                    p2_valid_r;
  logic                    p3_valid_r;

  logic [      NUM_RX-1:0] store_ren;
  logic [STORE_ADDR_W-1:0] store_raddr;
  logic [      WORD_W-1:0] store_rdata      [NUM_RX];

  always_comb begin
    job_samples      = i_ctx[job.tag].cfg.n_samples;
    job_ntx          = i_ctx[job.tag].cfg.n_tx;
    job_weight       = i_ctx[job.tag].cfg.sat_weight;
    in_flight        = 3'(p1_valid_r) + 3'(p2_valid_r) + 3'(p3_valid_r);
    credit           = 4'(out_count) + 4'(in_flight) < 4'(OUT_DEPTH);
    issue            = job_valid && credit;
    last_sample      = rd_index_r == job_samples - 1'b1;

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
      p1_valid_r     <= 1'b0;
    end else begin
      rd_rx_r        <= rd_rx_nxt;
      rd_index_r     <= rd_index_nxt;
      miss_loop_r    <= miss_loop_nxt;
      miss_tx_r      <= miss_tx_nxt;
      miss_done_r    <= miss_done_nxt;
      miss_started_r <= miss_started_nxt;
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
    p1_weight_r    <= job_weight;
  end

  // ===========================================================================
  // Chirp store: one bank per RX, both halves in each
  // ===========================================================================
  for (genvar r = 0; r < NUM_RX; r++) begin : g_bank
    tdbs_ram_1r1w #(
        .DEPTH(STORE_DEPTH),
        .WIDTH(WORD_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_wen  (store_write),
        .i_waddr(store_waddr),
        // interference flag, cleared until mitigation sets it on write
        .i_wdata({1'b0, in_beat.data[r]}),
        .i_ren  (store_ren[r]),
        .i_raddr(store_raddr),
        .o_rdata(store_rdata[r])
    );
  end

  // ===========================================================================
  // Read pipeline
  // ===========================================================================
  logic        [  WORD_W-1:0] word;
  smp_t                       p2_smp_r;
  logic                       p2_zero_r;
  logic                       p2_weigh_r;
  logic                       p2_flag_r;
  logic signed [SAMPLE_W-1:0] p2_re_r;
  logic signed [SAMPLE_W-1:0] p2_im_r;
  logic signed [  WEIGHT_W:0] p2_weight_r;
  smp_t                       p3_smp_r;
  logic                       p3_zero_r;
  logic                       p3_weigh_r;
  logic signed [SAMPLE_W-1:0] p3_re_r;
  logic signed [SAMPLE_W-1:0] p3_im_r;
  logic signed [  PROD_W-1:0] p3_prod_re_r;
  logic signed [  PROD_W-1:0] p3_prod_im_r;
  smp_t                       out_smp;
  logic                       unused_flag;

  assign word = store_rdata[p1_smp_r.rx];

  always_ff @(posedge i_clk) begin
    if (!core_rst_n) begin
      p2_valid_r <= 1'b0;
      p3_valid_r <= 1'b0;
    end else begin
      p2_valid_r <= p1_valid_r;
      p3_valid_r <= p2_valid_r;
    end
  end

  // Interference detection and the taper belong between the store word and
  // the weighting below; the flag bit travels with the sample for them.
  always_ff @(posedge i_clk) begin
    p2_smp_r    <= p1_smp_r;
    p2_zero_r   <= p1_zero_r;
    p2_weigh_r  <= p1_weigh_r;
    p2_flag_r   <= word[CPLX_W];
    p2_re_r     <= word[SAMPLE_W-1:0];
    p2_im_r     <= word[CPLX_W-1:SAMPLE_W];
    p2_weight_r <= {1'b0, p1_weight_r};
  end

  // weighting multiply
  always_ff @(posedge i_clk) begin
    p3_smp_r     <= p2_smp_r;
    p3_zero_r    <= p2_zero_r;
    p3_weigh_r   <= p2_weigh_r;
    p3_re_r      <= p2_re_r;
    p3_im_r      <= p2_im_r;
    p3_prod_re_r <= p2_re_r * p2_weight_r;
    p3_prod_im_r <= p2_im_r * p2_weight_r;
  end

  function automatic logic [SAMPLE_W-1:0] weigh(input logic signed [PROD_W-1:0] product);
    logic signed [PROD_W-15:0] rounded;
    rounded = (PROD_W - 14)'((product + PROD_W'(1 << 14)) >>> 15);
    if (rounded > (PROD_W - 14)'(2 ** (SAMPLE_W - 1) - 1))
      return SAMPLE_W'(2 ** (SAMPLE_W - 1) - 1);
    if (rounded < -(PROD_W - 14)'(2 ** (SAMPLE_W - 1))) return SAMPLE_W'(-(2 ** (SAMPLE_W - 1)));
    return rounded[SAMPLE_W-1:0];
  endfunction

  always_comb begin
    out_smp = p3_smp_r;
    if (p3_zero_r) begin
      out_smp.sample = '0;
    end else if (p3_weigh_r) begin
      out_smp.sample = {weigh(p3_prod_im_r), weigh(p3_prod_re_r)};
    end else begin
      out_smp.sample = {p3_im_r, p3_re_r};
    end
  end

  assign unused_flag = p2_flag_r;

  // ===========================================================================
  // Output queue
  // ===========================================================================
  logic [SMP_W-1:0] out_rdata;
  logic             out_ready;

  tdbs_fifo #(
      .WIDTH(SMP_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_queue (
      .i_clk  (i_clk),
      .i_rst_n(core_rst_n),
      .i_valid(p3_valid_r),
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
  logic [$clog2(JOB_DEPTH+1)-1:0] unused_job_count;

  assign unused_job_count = job_count;

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
                   o_smp_valid && !i_smp_ready |=> o_smp_valid && $stable(
      o_smp
  ));

  // credit keeps the output queue from overflowing
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!core_rst_n) p3_valid_r |-> out_ready);

  a_write_in_range :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
                   store_write |-> in_beat.index < NS_W'(MAX_NS));

  // reads come only from a closed half, writes only into an open one
  a_read_closed :
  assert property (@(posedge i_clk) disable iff (!core_rst_n) |store_ren |-> full_r[job.buffer]);

  a_write_open :
  assert property (@(posedge i_clk) disable iff (!core_rst_n) store_write |-> !full_r[wr_buf_r]);

  a_missing_run :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
                   job_push && in_beat.kind == TOK_MISSING |-> in_beat.index != '0);
`endif

endmodule
