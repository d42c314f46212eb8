// =============================================================================
// tdbs_itfm_read.sv : chirp store, read sequencer and burst flags
// =============================================================================

module tdbs_itfm_read
  import tdbs_pkg::*;
  import tdbs_itfm_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  ctx_t [     NUM_CTX-1:0]                             i_ctx,
    input  logic [     NUM_CTX-1:0][DILATE_W-1:0]               i_dilate,
    input  logic                                                i_job_push,
    input  job_t                                                i_job,
    output logic [   JOB_CNT_W-1:0]                             o_job_count,
    input  logic                                                i_store_write,
    input  logic [STORE_ADDR_W-1:0]                             i_store_waddr,
    input  logic [      NUM_RX-1:0][  CPLX_W-1:0]               i_store_wdata,
    input  logic [    NUM_BUFS-1:0]                             i_closed,
    input  logic [    NUM_BUFS-1:0]                             i_level_ready,
    input  logic [    NUM_BUFS-1:0]                             i_level_enable,
    input  logic [    NUM_BUFS-1:0][  NUM_RX-1:0]               i_level_whole,
    input  logic [    NUM_BUFS-1:0][  NUM_RX-1:0][THRESH_W-1:0] i_level_thresh,
    output logic                                                o_release,
    output logic                                                o_release_bank,
    output logic                                                o_smp_valid,
    input  logic                                                i_smp_ready,
    output smp_t                                                o_smp
);

  localparam int unsigned WORD_W = CPLX_W;
  localparam int unsigned IDX_W = $clog2(MAX_NS);
  localparam int unsigned OUT_DEPTH = 26;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned MARGIN_W = 8;
  localparam int unsigned SMP_W = $bits(smp_t);
  localparam int unsigned JOB_W = $bits(job_t);

  // ===========================================================================
  // Job queue
  // ===========================================================================
  logic             job_valid;
  logic             job_ready;
  logic             job_pop;
  logic [JOB_W-1:0] job_rdata;
  job_t             job;

  tdbs_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_job_push),
      .o_ready(job_ready),
      .i_data (i_job),
      .o_valid(job_valid),
      .i_ready(job_pop),
      .o_data (job_rdata),
      .o_count(o_job_count)
  );

  assign job = job_t'(job_rdata);

  // ===========================================================================
  // Read sequencer
  // ===========================================================================
  // Every issue becomes exactly one output, so one count of issued and not
  // yet delivered items bounds the output queue. A MISSING run is issued as
  // one token whatever its length, because rfft spends an output cycle on
  // every token it passes.
  logic [        RX_W-1:0] rd_rx_r;
  logic [        RX_W-1:0] rd_rx_nxt;
  logic [        NS_W-1:0] rd_index_r;
  logic [        NS_W-1:0] rd_index_nxt;
  logic [   OUT_CNT_W-1:0] pending_r;
  logic [   OUT_CNT_W-1:0] pending_nxt;

  logic                    credit;
  logic                    issue;
  logic                    deliver;
  logic [        NS_W-1:0] job_samples;
  logic                    last_sample;
  logic [        NS_W-1:0] issue_index;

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
  logic [      WORD_W-1:0] store_rdata  [NUM_RX];

  always_comb begin
    job_samples = i_ctx[job.tag].cfg.n_samples;
    deliver = o_smp_valid && i_smp_ready;
    credit = pending_r < OUT_CNT_W'(OUT_DEPTH);
    issue = job_valid && credit && (job.kind != TOK_CHIRP_END || i_level_ready[job.buffer]);
    last_sample = rd_index_r == job_samples - 1'b1;
    pending_nxt = pending_r + OUT_CNT_W'(issue) - OUT_CNT_W'(deliver);

    rd_rx_nxt = rd_rx_r;
    rd_index_nxt = rd_index_r;
    job_pop = 1'b0;
    o_release = 1'b0;
    o_release_bank = job.buffer;

    if (issue) begin
      case (job.kind)
        TOK_CHIRP_END: begin
          if (last_sample) begin
            rd_index_nxt = '0;
            rd_rx_nxt    = rd_rx_r + 1'b1;
            if (rd_rx_r == RX_W'(NUM_RX - 1)) begin
              job_pop   = 1'b1;
              o_release = 1'b1;
            end
          end else begin
            rd_index_nxt = rd_index_r + 1'b1;
          end
        end
        default: begin
          job_pop = 1'b1;
        end
      endcase
    end

    // a run's position count goes on in index
    case (job.kind)
      TOK_CHIRP_END: issue_index = rd_index_r;
      TOK_MISSING:   issue_index = job.count;
      default:       issue_index = '0;
    endcase

    store_ren   = '0;
    store_raddr = {job.buffer, rd_index_r[IDX_W-1:0]};
    if (issue && job.kind == TOK_CHIRP_END) begin
      store_ren[rd_rx_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_rx_r    <= '0;
      rd_index_r <= '0;
      pending_r  <= '0;
      p1_valid_r <= 1'b0;
    end else begin
      rd_rx_r    <= rd_rx_nxt;
      rd_index_r <= rd_index_nxt;
      pending_r  <= pending_nxt;
      p1_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    p1_smp_r       <= '0;
    p1_smp_r.kind  <= job.kind == TOK_CHIRP_END ? TOK_DATA : job.kind;
    p1_smp_r.tag   <= job.tag;
    p1_smp_r.loop  <= job.loop;
    p1_smp_r.tx    <= job.tx;
    p1_smp_r.rx    <= job.kind == TOK_CHIRP_END ? rd_rx_r : '0;
    p1_smp_r.index <= issue_index;
    p1_smp_r.last  <= job.kind == TOK_CHIRP_END && last_sample;
    p1_smp_r.drop  <= job.kind == TOK_FRAME_END && job.drop;
    p1_zero_r      <= job.zero || job.kind != TOK_CHIRP_END;
    p1_weigh_r     <= job.rx_sat[rd_rx_r];
    p1_whole_r     <= i_level_whole[job.buffer][rd_rx_r];
    p1_enable_r    <= i_level_enable[job.buffer];
    p1_thresh_r    <= i_level_thresh[job.buffer][rd_rx_r];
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
    assign store_wdata[r] = i_store_wdata[r];
  end

  for (genvar b = 0; b < NUM_BUFS; b++) begin : g_buf
    assign buf_wen[b] = i_store_write && i_store_waddr[STORE_ADDR_W-1] == 1'(b);
    assign buf_ren[b] = |store_ren && store_raddr[STORE_ADDR_W-1] == 1'(b);

    tdbs_ram_sp #(
        .DEPTH(MAX_NS),
        .WIDTH(NUM_RX * WORD_W)
    ) u_buf (
        .i_clk  (i_clk),
        .i_en   (buf_wen[b] || buf_ren[b]),
        .i_we   (buf_wen[b]),
        .i_addr (buf_wen[b] ? i_store_waddr[IDX_W-1:0] : store_raddr[IDX_W-1:0]),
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
    if (!i_rst_n) begin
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
    if (!i_rst_n) begin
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
      .i_rst_n (i_rst_n),
      .i_ctx   (i_ctx),
      .i_dilate(i_dilate),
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
      .i_rst_n(i_rst_n),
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (buf_wen & buf_ren) == '0);

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_smp_valid && !i_smp_ready |=> o_smp_valid && $stable(
      o_smp
  ));

  // credit keeps the output queue from overflowing
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid |-> out_ready);

  a_pending_covers_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_count <= pending_r);

  a_job_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_push |-> job_ready);

  // reads come only from a closed half
  a_read_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |store_ren |-> i_closed[job.buffer]);

  a_missing_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_job_push && i_job.kind == TOK_MISSING |-> i_job.count != '0);

  // a MISSING run leaves the job queue in the cycle it is issued
  a_run_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue && job.kind == TOK_MISSING |-> job_pop);
`endif

endmodule
