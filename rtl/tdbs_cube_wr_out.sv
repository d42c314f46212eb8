// =============================================================================
// tdbs_cube_wr_out.sv : cube pair write-out and AXI write port
// =============================================================================

module tdbs_cube_wr_out
  import tdbs_pkg::*;
  import tdbs_cube_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  ctx_t       [NUM_CTX-1:0]             i_ctx,
    input  logic                                 i_soft_reset,
    input  logic                                 i_job_valid,
    input  job_t                                 i_job,
    input  logic                                 i_job_stale,
    output logic                                 o_job_pop,
    input  logic                                 i_wr_pending,
    input  logic       [GROUP_W-1:0]             i_wr_group,
    output logic                                 o_stage_ren,
    output logic       [ SLOT_W-1:0]             o_stage_rslot,
    output stage_pos_t                           o_stage_rpos,
    input  logic       [ NUM_RX-1:0][CPLX_W-1:0] i_stage_rdata,
    output logic       [  SLOTS-1:0]             o_release_mask,
    output logic       [  SLOTS-1:0]             o_active_mask,
    output logic                                 o_wr_aw_valid,
    input  logic                                 i_wr_aw_ready,
    output dma_aw_t                              o_wr_aw,
    output logic                                 o_wr_w_valid,
    input  logic                                 i_wr_w_ready,
    output dma_w_t                               o_wr_w,
    input  logic                                 i_wr_b_valid,
    input  logic       [        1:0]             i_wr_b_resp,
    output logic                                 o_cube_done_valid,
    output logic       [  TAG_W-1:0]             o_cube_done_tag,
    output logic                                 o_cube_done_err
);

  localparam int unsigned WQ_DEPTH = 32;
  localparam int unsigned WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam int unsigned WQ_FIFO_CNT_W = $clog2(WQ_DEPTH);
  localparam int unsigned AQ_DEPTH = 4;
  localparam int unsigned AQ_FIFO_CNT_W = $clog2(AQ_DEPTH);
  localparam int unsigned DQ_DEPTH = 4;
  localparam int unsigned DQ_CNT_W = $clog2(DQ_DEPTH + 1);
  localparam int unsigned SEQ_CNT_W = 16;
  localparam int unsigned STRIDE_W = 17;
  localparam int unsigned OFFSET_W = 17;
  localparam int unsigned GROUP_CNT_W = 5;
  localparam int unsigned TILE_CNT_W = 6;
  localparam logic [WQ_CNT_W-1:0] WQ_BURST = WQ_CNT_W'(BURST_BEATS);
  localparam logic [BEAT_LEN_W-1:0] LAST_BEAT = BEAT_LEN_W'(BURST_BEATS - 1);

  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [SEQ_CNT_W-1:0] seq;
    logic                 empty;
  } done_t;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SETUP,
    ST_ADDR,
    ST_RUN
  } state_e;

  // ===========================================================================
  // Write-out engine
  // ===========================================================================
  state_e                     state_r;
  state_e                     state_nxt;
  job_t                       cur_r;
  job_t                       cur_nxt;
  logic   [   AXI_ADDR_W-1:0] addr_r;
  logic   [   AXI_ADDR_W-1:0] addr_nxt;
  logic   [   AXI_ADDR_W-1:0] base_r;
  logic   [   AXI_ADDR_W-1:0] base_nxt;
  logic   [     STRIDE_W-1:0] stride_r;
  logic   [     STRIDE_W-1:0] stride_nxt;
  logic   [        COL_W-1:0] col_r;
  logic   [        COL_W-1:0] col_nxt;
  logic   [        COL_W-1:0] col_last_r;
  logic   [        COL_W-1:0] col_last_nxt;
  logic   [   BEAT_LEN_W-1:0] beat_r;
  logic   [   BEAT_LEN_W-1:0] beat_nxt;
  logic   [    SEQ_CNT_W-1:0] burst_seq_r;
  logic   [    SEQ_CNT_W-1:0] burst_seq_nxt;
  logic   [    SEQ_CNT_W-1:0] marker_seq_r;
  logic   [    SEQ_CNT_W-1:0] marker_seq_nxt;
  logic   [     WQ_CNT_W-1:0] wq_space_r;
  logic   [     WQ_CNT_W-1:0] wq_space_nxt;
  logic                       stage_stall;
  logic   [      LOG2N_W-1:0] log2_nr_r;
  logic   [      LOG2N_W-1:0] log2_nr_nxt;
  logic                       stale_run_r;
  logic                       stale_run_nxt;

  // setup arithmetic
  logic   [         NL_W-1:0] job_loops;
  logic   [        NTX_W-1:0] job_ntx;
  logic   [      LOG2N_W-1:0] job_log2_nr;
  logic   [   AXI_ADDR_W-1:0] job_base;
  logic   [  GROUP_CNT_W-1:0] groups;
  logic   [   TILE_CNT_W-1:0] tiles;
  logic   [  GROUP_CNT_W-1:0] tile_group;
  logic   [   TILE_CNT_W-1:0] tile_pair;
  logic   [     OFFSET_W-1:0] pair_offset;

  // issue
  logic                       burst_start;
  logic                       issue;
  logic                       issue_zero;
  logic                       issue_last;
  logic                       rd_valid_r;
  logic                       rd_zero_r;
  logic                       rd_last_r;

  // done queue
  logic                       done_push;
  logic                       done_in_ready;
  done_t                      done_in;
  logic                       done_valid;
  logic                       done_pop;
  done_t                      done_out;

  // address queue
  logic   [AQ_FIFO_CNT_W-1:0] aq_count;
  logic   [WQ_FIFO_CNT_W-1:0] wq_count;
  logic   [     DQ_CNT_W-1:0] dq_count;
  logic                       aq_push;
  logic                       aq_in_ready;
  logic                       aq_fifo_valid;
  logic                       aq_load;
  logic   [   AXI_ADDR_W-1:0] aq_fifo_out;
  logic                       aq_valid_r;
  logic                       aq_valid_nxt;
  logic                       aq_pop;
  logic   [   AXI_ADDR_W-1:0] aq_out_r;

  // write queue
  logic                       wq_in_ready;
  logic   [   AXI_DATA_W-1:0] wq_in;
  logic                       wq_fifo_valid;
  logic                       wq_load;
  logic   [   AXI_DATA_W-1:0] wq_fifo_out;
  logic                       wq_valid_r;
  logic                       wq_valid_nxt;
  logic                       wq_pop;
  logic   [   AXI_DATA_W-1:0] wq_out_r;

  function automatic logic [TILE_CNT_W-1:0] times_ntx(input logic [GROUP_CNT_W-1:0] value,
                                                      input logic [NTX_W-1:0] n_tx);
    logic [TILE_CNT_W-1:0] result;
    case (n_tx)
      2'd2:    result = {value, 1'b0};
      2'd3:    result = {value, 1'b0} + TILE_CNT_W'(value);
      default: result = TILE_CNT_W'(value);
    endcase
    return result;
  endfunction

  always_comb begin
    job_loops = i_ctx[cur_r.tag].cfg.n_loops;
    job_ntx = i_ctx[cur_r.tag].cfg.n_tx;
    job_log2_nr = i_ctx[cur_r.tag].log2_nr;
    job_base    = i_ctx[cur_r.tag].cube_buf ? i_ctx[cur_r.tag].cfg.cube_base1 :
        i_ctx[cur_r.tag].cfg.cube_base0;
    groups = GROUP_CNT_W'((job_loops + NL_W'(15)) >> 4);
    tiles = times_ntx(groups, job_ntx);
    tile_group = GROUP_CNT_W'(cur_r.pair >> 3);
    tile_pair = times_ntx(tile_group, job_ntx) + TILE_CNT_W'(cur_r.tx);
    pair_offset = OFFSET_W'({tile_pair, cur_r.pair[2:0], 8'h00});
  end

  always_comb begin
    o_stage_rslot = beat_r[3] ? cur_r.odd_slot : cur_r.even_slot;
    o_stage_rpos = stage_pos({col_r, beat_r[2:0]}, log2_nr_r);
    stage_stall = i_wr_pending && !(beat_r[3] ? !cur_r.odd_valid : !cur_r.even_valid) &&
        i_wr_group == o_stage_rslot[SLOT_W-1-:GROUP_W];
  end

  always_comb begin
    state_nxt      = state_r;
    cur_nxt        = cur_r;
    addr_nxt       = addr_r;
    base_nxt       = base_r;
    stride_nxt     = stride_r;
    col_nxt        = col_r;
    col_last_nxt   = col_last_r;
    beat_nxt       = beat_r;
    burst_seq_nxt  = burst_seq_r;
    log2_nr_nxt    = log2_nr_r;

    o_job_pop      = 1'b0;
    done_push      = 1'b0;
    done_in.tag    = i_job.tag;
    done_in.seq    = burst_seq_r;
    done_in.empty  = burst_seq_r == marker_seq_r;
    burst_start    = 1'b0;
    issue          = 1'b0;
    o_release_mask = '0;
    o_active_mask  = '0;

    if (state_r != ST_IDLE) begin
      o_active_mask[cur_r.even_slot] = cur_r.even_valid;
      o_active_mask[cur_r.odd_slot]  = o_active_mask[cur_r.odd_slot] || cur_r.odd_valid;
    end

    case (state_r)
      ST_IDLE: begin
        if (i_job_valid) begin
          if (i_soft_reset || i_job_stale) begin
            o_job_pop = 1'b1;
          end else if (i_job.marker) begin
            o_job_pop = done_in_ready;
            done_push = done_in_ready;
          end else begin
            o_job_pop = 1'b1;
            cur_nxt   = i_job;
            state_nxt = ST_SETUP;
          end
        end
      end

      // The context is only looked up here, and the base is added a cycle
      // later, so that no input port reaches the address adder
      ST_SETUP: begin
        base_nxt     = job_base;
        addr_nxt     = AXI_ADDR_W'(pair_offset);
        stride_nxt   = STRIDE_W'({tiles, 11'h000});
        col_last_nxt = COL_W'((MAX_NR >> 3) - 1) >> (LOG2N_W'(RFFT_STAGES) - job_log2_nr);
        col_nxt      = '0;
        beat_nxt     = '0;
        log2_nr_nxt  = job_log2_nr;
        state_nxt    = ST_ADDR;
      end

      ST_ADDR: begin
        addr_nxt  = base_r + addr_r;
        state_nxt = ST_RUN;
      end

      default: begin
        if (beat_r == '0) begin
          if (i_soft_reset || stale_run_r) begin
            o_release_mask = o_active_mask;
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
              o_release_mask = o_active_mask;
              state_nxt    = ST_IDLE;
            end
          end
        end
      end
    endcase

    // Burst count at the last frame end, or at a soft reset, which ends the
    // bursts of the abandoned frames
    marker_seq_nxt = (done_push || i_soft_reset) ? burst_seq_nxt : marker_seq_r;

    // A job caught by a soft reset stops at its next burst boundary, even when
    // the soft reset has ended by then
    stale_run_nxt = (stale_run_r || i_soft_reset) && state_nxt != ST_IDLE;

    // staging read of the issued beat
    issue_zero = beat_r[3] ? !cur_r.odd_valid : !cur_r.even_valid;
    issue_last = beat_r == LAST_BEAT;
    o_stage_ren  = issue && !issue_zero;
    aq_push    = burst_start;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      beat_r       <= '0;
      burst_seq_r  <= '0;
      marker_seq_r <= '0;
      rd_valid_r   <= 1'b0;
      stale_run_r  <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      beat_r       <= beat_nxt;
      burst_seq_r  <= burst_seq_nxt;
      marker_seq_r <= marker_seq_nxt;
      rd_valid_r   <= issue;
      stale_run_r  <= stale_run_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    cur_r      <= cur_nxt;
    addr_r     <= addr_nxt;
    base_r     <= base_nxt;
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
  assign wq_in = rd_zero_r ? '0 : i_stage_rdata;

  // The address and write queues end in a head register, so the AXI ports
  // are driven from flops rather than through the FIFO read multiplexer. The
  // head is one of the queue's entries, which keeps the depth unchanged.
  tdbs_fifo #(
      .WIDTH(AXI_ADDR_W),
      .DEPTH(AQ_DEPTH - 1)
  ) u_addr_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aq_push),
      .o_ready(aq_in_ready),
      .i_data (addr_r),
      .o_valid(aq_fifo_valid),
      .i_ready(aq_load),
      .o_data (aq_fifo_out),
      .o_count(aq_count)
  );

  tdbs_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(WQ_DEPTH - 1)
  ) u_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_valid_r),
      .o_ready(wq_in_ready),
      .i_data (wq_in),
      .o_valid(wq_fifo_valid),
      .i_ready(wq_load),
      .o_data (wq_fifo_out),
      .o_count(wq_count)
  );

  // queue heads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aq_valid_r <= 1'b0;
      wq_valid_r <= 1'b0;
    end else begin
      aq_valid_r <= aq_valid_nxt;
      wq_valid_r <= wq_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aq_load) begin
      aq_out_r <= aq_fifo_out;
    end
    if (wq_load) begin
      wq_out_r <= wq_fifo_out;
    end
  end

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
  logic [  CREDIT_W-1:0] open_bursts_r;
  logic [  CREDIT_W-1:0] open_bursts_nxt;
  logic [  CREDIT_W-1:0] stale_bursts_r;
  logic [  CREDIT_W-1:0] stale_bursts_nxt;
  logic [  DQ_CNT_W-1:0] stale_done_r;
  logic [  DQ_CNT_W-1:0] stale_done_nxt;
  logic [  CREDIT_W-1:0] w_credit_r;
  logic [  CREDIT_W-1:0] w_credit_nxt;
  logic [BEAT_LEN_W-1:0] w_beat_r;
  logic [BEAT_LEN_W-1:0] w_beat_nxt;
  logic                  aw_hold_r;
  logic                  aw_hold_nxt;
  logic                  aw_valid_r;
  logic                  aw_valid_nxt;
  logic                  w_valid_r;
  logic                  w_valid_nxt;
  logic                  w_last_r;
  logic                  w_last_nxt;
  logic                  soft_r;
  logic                  strb_off_r;
  logic                  strb_off_nxt;
  logic [ SEQ_CNT_W-1:0] retire_r;
  logic [ SEQ_CNT_W-1:0] retire_nxt;
  logic                  err_r;
  logic                  err_nxt;
  logic                  done_valid_r;
  logic                  done_valid_nxt;
  logic [     TAG_W-1:0] done_tag_r;
  logic                  done_err_r;
  logic                  done_err_nxt;

  logic                  dropping;
  logic                  dropping_nxt;
  logic                  aw_fire;
  logic                  w_fire;
  logic                  discard;
  logic                  discard_last;
  logic                  b_err;
  logic [ SEQ_CNT_W-1:0] done_left;
  logic                  push_last;

  // Every AW and W output is a flop, loaded from the next state of the
  // queue heads and counters. Bursts left without an AW by a soft reset are
  // still dropped after it ends.
  assign dropping      = soft_r || stale_bursts_r != '0;
  assign o_wr_aw_valid = aw_valid_r;
  assign o_wr_aw.addr  = aq_out_r;
  assign o_wr_aw.len   = LAST_BEAT;
  assign o_wr_w_valid  = w_valid_r;
  assign o_wr_w.data   = wq_out_r;
  assign o_wr_w.strb   = strb_off_r ? '0 : '1;
  assign o_wr_w.last   = w_last_r;

  always_comb begin
    aw_fire = o_wr_aw_valid && i_wr_aw_ready;
    w_fire = o_wr_w_valid && i_wr_w_ready;

    // Complete bursts whose AW was never raised are dropped on a soft reset
    discard = dropping && w_credit_r == '0 && ready_bursts_r != '0 && !aw_hold_r && wq_valid_r;
    discard_last = discard && w_last_r;

    // Bursts without an AW at a soft reset, other than one held on the bus
    open_bursts_nxt = open_bursts_r + CREDIT_W'(burst_start) - CREDIT_W'(aw_fire) -
        CREDIT_W'(discard_last);
    if (soft_r) begin
      stale_bursts_nxt = open_bursts_nxt - CREDIT_W'(o_wr_aw_valid && !i_wr_aw_ready);
    end else begin
      stale_bursts_nxt = stale_bursts_r - CREDIT_W'(discard_last);
    end

    wq_pop = w_fire || discard;
    aq_pop = aw_fire || discard_last;
    push_last = rd_valid_r && rd_last_r;

    ready_bursts_nxt = ready_bursts_r + CREDIT_W'(push_last) - CREDIT_W'(aw_fire) -
        CREDIT_W'(discard_last);
    w_credit_nxt = w_credit_r + CREDIT_W'(aw_fire) - CREDIT_W'(w_fire && w_last_r);
    w_beat_nxt = wq_pop ? w_beat_r + 1'b1 : w_beat_r;
    wq_space_nxt = wq_space_r - (burst_start ? WQ_BURST : '0) + WQ_CNT_W'(wq_pop);

    // queue heads
    aq_load = aq_fifo_valid && (!aq_valid_r || aq_pop);
    aq_valid_nxt = aq_load || (aq_valid_r && !aq_pop);
    wq_load = wq_fifo_valid && (!wq_valid_r || wq_pop);
    wq_valid_nxt = wq_load || (wq_valid_r && !wq_pop);

    // port registers
    dropping_nxt = i_soft_reset || stale_bursts_nxt != '0;
    aw_hold_nxt = o_wr_aw_valid && !i_wr_aw_ready;
    aw_valid_nxt = aq_valid_nxt && ready_bursts_nxt != '0 && (!dropping_nxt || aw_hold_nxt);
    w_valid_nxt = wq_valid_nxt && w_credit_nxt != '0;
    w_last_nxt = w_beat_nxt == LAST_BEAT;

    // Strobes are fixed when a beat is first offered, so a soft reset that
    // begins while the beat waits leaves it unchanged
    strb_off_nxt = (o_wr_w_valid && !i_wr_w_ready) ? strb_off_r : i_soft_reset;

    b_err = i_wr_b_valid && i_wr_b_resp != RESP_OKAY;
    retire_nxt = retire_r + SEQ_CNT_W'(i_wr_b_valid) + SEQ_CNT_W'(discard_last);

    // B responses return in order, so every one after the marker is the next frame's.
    // The count may pass a marker's number: two markers share it after a frame
    // without bursts, and a B can retire in the cycle the first one leaves.
    done_left = done_out.seq - retire_r;
    done_pop = done_valid && (i_soft_reset || stale_done_r != '0 || done_left == '0 ||
                              done_left[SEQ_CNT_W-1]);
    // A frame without bursts has no response of its own, so the errors seen so
    // far stay with the frame after it
    done_valid_nxt = done_pop && !i_soft_reset && stale_done_r == '0;
    done_err_nxt = err_r && !done_out.empty;
    err_nxt = err_r || b_err;
    if (done_valid_nxt && !done_out.empty) begin
      err_nxt = b_err;
    end

    // A soft reset drops the queued frame ends, and the responses it drains
    // belong to the abandoned frames
    if (i_soft_reset) begin
      stale_done_nxt = dq_count - DQ_CNT_W'(done_pop);
    end else begin
      stale_done_nxt = stale_done_r - DQ_CNT_W'(stale_done_r != '0 && done_pop);
    end
    if (i_soft_reset || soft_r) begin
      err_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_bursts_r <= '0;
      open_bursts_r  <= '0;
      stale_bursts_r <= '0;
      stale_done_r   <= '0;
      w_credit_r     <= '0;
      w_beat_r       <= '0;
      wq_space_r     <= WQ_CNT_W'(WQ_DEPTH);
      aw_hold_r      <= 1'b0;
      aw_valid_r     <= 1'b0;
      w_valid_r      <= 1'b0;
      w_last_r       <= 1'b0;
      soft_r         <= 1'b0;
      strb_off_r     <= 1'b0;
      retire_r       <= '0;
      err_r          <= 1'b0;
      done_valid_r   <= 1'b0;
    end else begin
      ready_bursts_r <= ready_bursts_nxt;
      open_bursts_r  <= open_bursts_nxt;
      stale_bursts_r <= stale_bursts_nxt;
      stale_done_r   <= stale_done_nxt;
      w_credit_r     <= w_credit_nxt;
      w_beat_r       <= w_beat_nxt;
      wq_space_r     <= wq_space_nxt;
      aw_hold_r      <= aw_hold_nxt;
      aw_valid_r     <= aw_valid_nxt;
      w_valid_r      <= w_valid_nxt;
      w_last_r       <= w_last_nxt;
      soft_r         <= i_soft_reset;
      strb_off_r     <= strb_off_nxt;
      retire_r       <= retire_nxt;
      err_r          <= err_nxt;
      done_valid_r   <= done_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_valid_nxt) begin
      done_tag_r <= done_out.tag;
      done_err_r <= done_err_nxt;
    end
  end

  // Queue counts are covered by the space and credit checks below
  logic unused_counts;
  assign unused_counts = ^{aq_count, wq_count, wq_in_ready};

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

  // The port registers hold what the queue heads and counters offer
  a_aw_valid_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wr_aw_valid == (aq_valid_r && ready_bursts_r != '0 && (!dropping || aw_hold_r)));

  a_w_valid_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wr_w_valid == (wq_valid_r && w_credit_r != '0));

  a_w_last_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_w.last == (w_beat_r == LAST_BEAT));

  a_aq_head_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aq_pop |-> aq_valid_r);

  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_w_valid |-> w_credit_r != '0);

  a_aw_full_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_aw_valid |-> ready_bursts_r != '0);

  a_wq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_valid_r |-> wq_in_ready);

  a_wq_space_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_space_r <= WQ_CNT_W'(WQ_DEPTH));

  a_retire_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (burst_seq_r - retire_r) <= SEQ_CNT_W'(2 * MAX_OUTSTANDING + 4));

  // Bursts without an AW: the complete ones, the one being read from staging
  // and the one whose last beat enters the W queue
  a_open_bursts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   open_bursts_r == ready_bursts_r + CREDIT_W'(beat_r != '0) +
                   CREDIT_W'(rd_valid_r && rd_last_r));

  // Work of an abandoned frame
  a_stale_bursts_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_bursts_r <= open_bursts_r);

  a_stale_done_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_done_r <= dq_count);

  a_no_stale_write_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == ST_IDLE && state_nxt == ST_SETUP |-> !i_soft_reset && !i_job_stale);

  a_stale_job_stops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   stale_run_r && state_r == ST_RUN && beat_r == '0 |=> state_r == ST_IDLE);

  a_no_done_in_soft_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_soft_reset |=> !o_cube_done_valid);

  // Staging slots go back whole when a job ends
  a_release_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r != ST_IDLE && state_nxt == ST_IDLE |-> o_release_mask == o_active_mask);

  // The head frame end is never further than the responses in flight
  a_done_in_reach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   done_valid |-> done_left[SEQ_CNT_W-1] ||
                   done_left <= SEQ_CNT_W'(2 * MAX_OUTSTANDING + 4));
`endif

endmodule
