// =============================================================================
// tdbs_ctl_recq.sv : descriptor ring, record queue and record writer
// =============================================================================

module tdbs_ctl_recq
  import tdbs_pkg::*;
#(
    localparam int RING_CNT_W  = RING_IDX_W + 1,
    localparam int QUEUE_DEPTH = 16,
    localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Ring setup and doorbell
    input  logic                          i_ring_setup,
    input  logic         [AXI_ADDR_W-1:0] i_ring_base_cfg,
    input  logic         [RING_CNT_W-1:0] i_ring_size_cfg,
    input  logic                          i_doorbell_valid,
    input  logic         [RING_CNT_W-1:0] i_doorbell_count,
    output logic         [AXI_ADDR_W-1:0] o_ring_base,
    output logic         [RING_IDX_W-1:0] o_head,
    output logic         [RING_IDX_W-1:0] o_tail,
    output logic         [RING_CNT_W-1:0] o_count,
    output logic         [RING_CNT_W-1:0] o_room,
    output logic                          o_queue_live,
    // Frame starts
    input  logic                          i_start_valid,
    input  logic                          i_start_take,
    input  logic                          i_start_queue,
    input  logic                          i_start_run,
    input  logic         [     SEQ_W-1:0] i_start_seq,
    input  drop_reason_e                  i_start_reason,
    input  logic         [    TIME_W-1:0] i_start_time,
    input  logic                          i_plan_take,
    input  logic                          i_plan_queue,
    input  logic                          i_plan_run,
    output logic         [           1:0] o_desc_avail_nxt,
    output logic         [           1:0] o_queue_full_nxt,
    output logic         [           1:0] o_run_busy_nxt,
    // Context records
    input  ctx_t         [   NUM_CTX-1:0] i_ctx,
    input  record_t      [   NUM_CTX-1:0] i_ctx_rec,
    input  logic         [   NUM_CTX-1:0] i_ctx_ready,
    output logic                          o_ctx_free_valid,
    output logic         [     TAG_W-1:0] o_ctx_free_tag,
    // Record write
    output logic                          o_rec_valid,
    input  logic                          i_rec_ready,
    output logic         [RING_IDX_W-1:0] o_rec_index,
    output record_t                       o_rec,
    input  logic                          i_rec_done_valid,
    input  logic                          i_rec_done_err,
    // Status
    input  logic                          i_ring_error,
    input  logic                          i_soft_active,
    input  logic                          i_soft_clear,
    output logic                          o_irq_frame,
    output logic                          o_irq_drop,
    output logic                          o_ring_err_valid,
    output logic         [           8:0] o_ring_err_info
);

  typedef enum logic [1:0] {
    WR_IDLE,
    WR_SEND,
    WR_WAIT
  } wr_state_e;

  typedef enum logic [1:0] {
    SRC_CTX,
    SRC_QUEUE,
    SRC_RUN
  } src_e;

  // ===========================================================================
  // State
  // ===========================================================================
  logic         [ AXI_ADDR_W-1:0] ring_base_r;
  logic         [ RING_CNT_W-1:0] ring_size_r;
  logic         [ RING_IDX_W-1:0] head_r;
  logic         [ RING_IDX_W-1:0] head_nxt;
  logic         [ RING_IDX_W-1:0] tail_r;
  logic         [ RING_IDX_W-1:0] tail_nxt;
  logic         [ RING_CNT_W-1:0] count_r;
  logic         [ RING_CNT_W-1:0] count_nxt;
  logic         [ RING_CNT_W-1:0] owed_r;
  logic         [ RING_CNT_W-1:0] owed_nxt;
  logic         [      SEQ_W-1:0] waiting_r;
  logic         [      SEQ_W-1:0] waiting_nxt;
  logic         [      SEQ_W-1:0] assigned_seq_r;
  logic         [      SEQ_W-1:0] assigned_seq_nxt;
  logic         [      SEQ_W-1:0] write_seq_r;
  logic         [      SEQ_W-1:0] write_seq_nxt;

  logic         [      SEQ_W-1:0] queue_seq_r      [QUEUE_DEPTH];
  drop_reason_e                   queue_reason_r   [QUEUE_DEPTH];
  logic         [     TIME_W-1:0] queue_time_r     [QUEUE_DEPTH];
  logic         [QUEUE_PTR_W-1:0] queue_rd_r;
  logic         [QUEUE_PTR_W-1:0] queue_wr_r;
  logic         [  QUEUE_PTR_W:0] queue_count_r;
  logic         [  QUEUE_PTR_W:0] queue_count_nxt;
  logic         [      SEQ_W-1:0] run_count_r;
  logic         [      SEQ_W-1:0] run_count_nxt;
  logic         [      SEQ_W-1:0] run_seq_r;
  logic         [      SEQ_W-1:0] run_seq_nxt;

  wr_state_e                      wr_state_r;
  wr_state_e                      wr_state_nxt;
  src_e                           src_r;
  src_e                           src_nxt;
  logic         [      TAG_W-1:0] src_tag_r;
  logic         [      TAG_W-1:0] src_tag_nxt;
  record_t                        rec_r;
  record_t                        rec_nxt;
  logic         [ RING_IDX_W-1:0] rec_index_r;

  // ===========================================================================
  // Ring indices
  // ===========================================================================
  function automatic logic [RING_IDX_W-1:0] ring_next(input logic [RING_IDX_W-1:0] index,
                                                      input logic [RING_CNT_W-1:0] size);
    return ({1'b0, index} + 1'b1 >= size) ? '0 : index + 1'b1;
  endfunction

  logic                  assign_now;
  logic [RING_CNT_W-1:0] count_stay;
  logic [     SEQ_W-1:0] assigned_stay;
  logic                  done_ok;
  logic                  done_err;
  logic                  queue_push;
  logic                  queue_pop;

  always_comb begin
    done_ok    = (wr_state_r == WR_WAIT) && i_rec_done_valid && !i_rec_done_err;
    done_err   = (wr_state_r == WR_WAIT) && i_rec_done_valid && i_rec_done_err;

    // The oldest record still without a descriptor takes HEAD
    assign_now = (waiting_r != '0) && (count_r != '0) && !i_soft_active;

    head_nxt   = head_r;
    if (i_start_take || assign_now) head_nxt = ring_next(head_r, ring_size_r);
    tail_nxt   = done_ok ? ring_next(tail_r, ring_size_r) : tail_r;

    // The frame start comes late, so the counts it moves are made for both of
    // its values from the registers and picked by it last
    count_stay = count_r - RING_CNT_W'(assign_now);
    if (i_doorbell_valid) count_stay = count_stay + i_doorbell_count;
    count_nxt = i_start_take ? count_stay - 1'b1 : count_stay;
    owed_nxt = owed_r + RING_CNT_W'(i_start_take) + RING_CNT_W'(assign_now) - RING_CNT_W'(done_ok);
    waiting_nxt = waiting_r + SEQ_W'(i_start_valid && !i_start_take) - SEQ_W'(assign_now);
    assigned_stay = assigned_seq_r + SEQ_W'(assign_now);
    assigned_seq_nxt = i_start_take ? assigned_stay + 1'b1 : assigned_stay;

    if (i_ring_setup) begin
      head_nxt  = '0;
      tail_nxt  = '0;
      count_nxt = '0;
      owed_nxt  = '0;
    end
    if (i_soft_clear) begin
      head_nxt         = '0;
      tail_nxt         = '0;
      count_nxt        = '0;
      owed_nxt         = '0;
      waiting_nxt      = '0;
      assigned_seq_nxt = '0;
    end
  end

  // ===========================================================================
  // Record queue and count of unkept records
  // ===========================================================================
  always_comb begin
    queue_push = i_start_queue;
    queue_pop = done_ok && (src_r == SRC_QUEUE);
    queue_count_nxt = queue_count_r + (QUEUE_PTR_W + 1)'(queue_push) -
        (QUEUE_PTR_W + 1)'(queue_pop);

    run_count_nxt = run_count_r;
    run_seq_nxt = run_seq_r;
    if (done_ok && (src_r == SRC_RUN)) begin
      run_count_nxt = run_count_nxt - 1'b1;
      run_seq_nxt   = run_seq_r + 1'b1;
    end
    if (i_start_run) begin
      if (run_count_nxt == '0) run_seq_nxt = i_start_seq;
      run_count_nxt = run_count_nxt + 1'b1;
    end

    if (i_soft_clear) begin
      queue_count_nxt = '0;
      run_count_nxt   = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_push) begin
      queue_seq_r[queue_wr_r]    <= i_start_seq;
      queue_reason_r[queue_wr_r] <= i_start_reason;
      queue_time_r[queue_wr_r]   <= i_start_time;
    end
  end

  // ===========================================================================
  // Ring and queue outlook for the start decision
  // ===========================================================================
  // The sequencer decides the next frame start for both values of this
  // cycle's frame start, so the counts are made for both from what a frame
  // start would do. The record-done response also comes late, so the counts
  // it lowers are compared from the registers and it picks last. The
  // comparisons are kept as nets, because the mapper would otherwise take
  // them from the count decrements after the response.
  logic [RING_CNT_W-1:0] case_count;
  logic [     SEQ_W-1:0] case_waiting;
  logic                  case_take;
  logic                  case_queue;
  logic                  case_run;
  logic                  run_done;
  (* keep *)
  logic                  queue_below_full;
  (* keep *)
  logic                  queue_full;
  (* keep *)
  logic                  queue_above_full;
  (* keep *)
  logic                  run_zero;
  (* keep *)
  logic                  run_one;
  (* keep *)
  logic                  run_all_ones;

  always_comb begin
    run_done         = done_ok && (src_r == SRC_RUN);
    queue_below_full = queue_count_r == (QUEUE_PTR_W + 1)'(QUEUE_DEPTH - 1);
    queue_full       = queue_count_r == (QUEUE_PTR_W + 1)'(QUEUE_DEPTH);
    queue_above_full = queue_count_r == (QUEUE_PTR_W + 1)'(QUEUE_DEPTH + 1);
    run_zero         = run_count_r == '0;
    run_one          = run_count_r == SEQ_W'(1);
    run_all_ones     = run_count_r == '1;

    for (int start = 0; start < 2; start++) begin
      case_take  = (start == 1) && i_plan_take;
      case_queue = (start == 1) && i_plan_queue;
      case_run   = (start == 1) && i_plan_run;

      case_count = count_r - RING_CNT_W'(case_take) - RING_CNT_W'(assign_now);
      if (i_doorbell_valid) case_count = case_count + i_doorbell_count;
      case_waiting = waiting_r + SEQ_W'((start == 1) && !case_take) - SEQ_W'(assign_now);
      if (i_ring_setup) case_count = '0;
      o_desc_avail_nxt[start] = (case_count != '0) && (case_waiting == '0) && !i_soft_clear;

      if (case_queue == queue_pop) o_queue_full_nxt[start] = queue_full;
      else if (case_queue) o_queue_full_nxt[start] = queue_below_full;
      else o_queue_full_nxt[start] = queue_above_full;

      if (case_run == run_done) o_run_busy_nxt[start] = !run_zero;
      else if (case_run) o_run_busy_nxt[start] = !run_all_ones;
      else o_run_busy_nxt[start] = !run_one;

      if (i_soft_clear) begin
        o_queue_full_nxt[start] = 1'b0;
        o_run_busy_nxt[start]   = 1'b0;
      end
    end
  end

  // ===========================================================================
  // Record writer
  // ===========================================================================
  logic               has_desc;
  logic [NUM_CTX-1:0] ctx_match;
  logic               queue_match;
  logic               run_match;
  logic [  TAG_W-1:0] match_tag;

  always_comb begin
    has_desc  = write_seq_r != assigned_seq_r;
    ctx_match = '0;
    match_tag = '0;
    for (int i = 0; i < NUM_CTX; i++) begin
      if (i_ctx[i].valid && (i_ctx[i].seq == write_seq_r)) begin
        ctx_match[i] = 1'b1;
        match_tag    = TAG_W'(i);
      end
    end
    queue_match   = (queue_count_r != '0) && (queue_seq_r[queue_rd_r] == write_seq_r);
    run_match     = (run_count_r != '0) && (run_seq_r == write_seq_r);

    wr_state_nxt  = wr_state_r;
    src_nxt       = src_r;
    src_tag_nxt   = src_tag_r;
    rec_nxt       = rec_r;
    write_seq_nxt = write_seq_r;

    unique case (wr_state_r)
      WR_IDLE: begin
        if (!i_soft_active && !i_ring_error && has_desc) begin
          if ((ctx_match != '0) && i_ctx_ready[match_tag]) begin
            wr_state_nxt = WR_SEND;
            src_nxt      = SRC_CTX;
            src_tag_nxt  = match_tag;
            rec_nxt      = i_ctx_rec[match_tag];
          end else if (queue_match) begin
            wr_state_nxt       = WR_SEND;
            src_nxt            = SRC_QUEUE;
            rec_nxt            = '0;
            rec_nxt.seq        = write_seq_r;
            rec_nxt.dropped    = 1'b1;
            rec_nxt.reason     = queue_reason_r[queue_rd_r];
            rec_nxt.start_kept = 1'b1;
            rec_nxt.t_start    = queue_time_r[queue_rd_r];
          end else if (run_match) begin
            wr_state_nxt    = WR_SEND;
            src_nxt         = SRC_RUN;
            rec_nxt         = '0;
            rec_nxt.seq     = write_seq_r;
            rec_nxt.dropped = 1'b1;
            rec_nxt.reason  = DROP_NO_DESCRIPTOR;
          end
        end
      end
      WR_SEND: if (o_rec_valid && i_rec_ready) wr_state_nxt = WR_WAIT;
      WR_WAIT: begin
        if (done_ok) begin
          wr_state_nxt  = WR_IDLE;
          write_seq_nxt = write_seq_r + 1'b1;
        end else if (done_err) begin
          wr_state_nxt = WR_IDLE;
        end
      end
      default: wr_state_nxt = WR_IDLE;
    endcase

    // A soft reset abandons the record being offered; the dma drains any
    // write already accepted before the state is cleared
    if (i_soft_active && (wr_state_r == WR_SEND)) wr_state_nxt = WR_IDLE;
    if (i_soft_clear) begin
      wr_state_nxt  = WR_IDLE;
      write_seq_nxt = '0;
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_base_r    <= '0;
      ring_size_r    <= '0;
      head_r         <= '0;
      tail_r         <= '0;
      count_r        <= '0;
      owed_r         <= '0;
      waiting_r      <= '0;
      assigned_seq_r <= '0;
      write_seq_r    <= '0;
      queue_rd_r     <= '0;
      queue_wr_r     <= '0;
      queue_count_r  <= '0;
      run_count_r    <= '0;
      run_seq_r      <= '0;
      wr_state_r     <= WR_IDLE;
      src_r          <= SRC_CTX;
      src_tag_r      <= '0;
      rec_index_r    <= '0;
    end else begin
      if (i_ring_setup) begin
        ring_base_r <= i_ring_base_cfg;
        ring_size_r <= i_ring_size_cfg;
      end else if (i_soft_clear) begin
        ring_size_r <= '0;
      end
      head_r         <= head_nxt;
      tail_r         <= tail_nxt;
      count_r        <= count_nxt;
      owed_r         <= owed_nxt;
      waiting_r      <= waiting_nxt;
      assigned_seq_r <= assigned_seq_nxt;
      write_seq_r    <= write_seq_nxt;
      queue_count_r  <= queue_count_nxt;
      run_count_r    <= run_count_nxt;
      run_seq_r      <= run_seq_nxt;
      wr_state_r     <= wr_state_nxt;
      src_r          <= src_nxt;
      src_tag_r      <= src_tag_nxt;
      if (wr_state_r == WR_IDLE) rec_index_r <= tail_r;
      if (i_soft_clear) begin
        queue_rd_r <= '0;
        queue_wr_r <= '0;
      end else begin
        if (queue_push) queue_wr_r <= queue_wr_r + 1'b1;
        if (queue_pop) queue_rd_r <= queue_rd_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    rec_r <= rec_nxt;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_ring_base      = ring_base_r;
  assign o_head           = head_r;
  assign o_tail           = tail_r;
  assign o_count          = count_r;
  assign o_room           = ring_size_r - count_r - owed_r;
  assign o_queue_live     = (queue_count_r != '0) || (run_count_r != '0);
  assign o_ctx_free_valid = done_ok && (src_r == SRC_CTX);
  assign o_ctx_free_tag   = src_tag_r;
  // A record still offered when a soft reset or RING_ERROR begins is withheld
  assign o_rec_valid      = (wr_state_r == WR_SEND) && !i_soft_active && !i_ring_error;
  assign o_rec_index      = rec_index_r;
  assign o_rec            = rec_r;
  assign o_irq_frame      = done_ok && !rec_r.dropped;
  assign o_irq_drop       = done_ok && rec_r.dropped;
  assign o_ring_err_valid = done_err;
  assign o_ring_err_info  = {1'b1, rec_index_r};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_rec_valid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_active)
                   o_rec_valid && !i_rec_ready |=> o_rec_valid && $stable(
      o_rec
  ) && $stable(
      o_rec_index
  ));
  a_setup_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ring_setup |-> (owed_r == '0) && (waiting_r == '0) && !i_start_take && !assign_now);
  a_take_or_assign :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_start_take && assign_now));
  a_take_has_desc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start_take |-> (count_r != '0) && (waiting_r == '0));
  a_ring_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   {1'b0, count_r} + {1'b0, owed_r} <= {1'b0, ring_size_r});
  a_owed_matches_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   SEQ_W'(owed_r) == assigned_seq_r - write_seq_r);
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   queue_count_r <= (QUEUE_PTR_W + 1)'(QUEUE_DEPTH));
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   queue_count_r == (QUEUE_PTR_W + 1)'(QUEUE_DEPTH) |-> !queue_push || queue_pop);
  a_single_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {queue_match, run_match, ctx_match}
  ));
  a_record_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rec_valid |-> o_rec.seq == write_seq_r);
  a_plan_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start_take == (i_start_valid && i_plan_take));
  a_plan_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start_queue == (i_start_valid && i_plan_queue));
  a_plan_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start_run == (i_start_valid && i_plan_run));
  a_ctx_record_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid |-> o_rec_index == tail_r);
`endif

endmodule
