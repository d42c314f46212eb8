// =============================================================================
// tdbs_dbf_merge.sv : cell words, cell-map writes and detections
// =============================================================================

module tdbs_dbf_merge
  import tdbs_pkg::*;
  import tdbs_dbf_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_flush,
    input ctx_t [NUM_CTX-1:0] i_ctx,

    // beamformer results
    input logic                   i_res_valid,
    input logic      [SLOT_W-1:0] i_res_slot,
    input logic      [       1:0] i_res_rsub,
    input logic      [ DOP_W-1:0] i_res_dop,
    input beam_res_t              i_res      [LANES],

    // block hand-over
    input  logic i_block_avail_nxt,
    output logic o_block_merged,

    // CFAR decisions
    input  logic      i_dec_valid,
    output logic      o_dec_ready,
    input  cfar_dec_t i_dec,

    // cell-map write client
    output logic          o_cm_aw_valid,
    input  logic          i_cm_aw_ready,
    output dma_aw_t       o_cm_aw,
    output logic          o_cm_w_valid,
    input  logic          i_cm_w_ready,
    output dma_w_t        o_cm_w,
    input  logic          i_cm_b_valid,
    input  logic    [1:0] i_cm_b_resp,

    // detections and completion
    output logic             o_det_valid,
    input  logic             i_det_ready,
    output det_t             o_det,
    output logic             o_p1_done_valid,
    output logic [TAG_W-1:0] o_p1_done_tag,
    output logic             o_p1_done_err,
    output logic             o_idle
);

  localparam int RSUBS = 4;
  localparam int RSUB_W = $clog2(RSUBS);
  localparam int LANE_BIT = RSUB_W;
  localparam int RES_W = $bits(beam_res_t);
  localparam int CELL_RES_W = LANES * RES_W;
  localparam int STORE_W = RSUBS * CELL_RES_W;
  localparam int DET_DEPTH = 4;
  localparam int DET_CNT_W = $clog2(DET_DEPTH + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_CLOSE
  } state_e;

  // ===========================================================================
  // Beamformer result store, three blocks
  // ===========================================================================
  // One one-port RAM per block slot, a word per Doppler bin holding the four
  // range offsets. A slot is written only while no decision reads it, and
  // the four offsets of a bin arrive back to back, so a word is written
  // once, whole, with its last offset.
  logic [  RSUBS-2:0][CELL_RES_W-1:0] gather_r;
  logic [STORE_W-1:0]                 store_wdata;
  logic [STORE_W-1:0]                 store_rdata [SLOTS];
  logic [STORE_W-1:0]                 read_word;
  logic                               accept;
  logic [ SLOT_W-1:0]                 slot_r;
  logic [ SLOT_W-1:0]                 read_slot_r;

  always_ff @(posedge i_clk) begin
    if (i_res_valid && i_res_rsub != 2'(RSUBS - 1)) begin
      gather_r[i_res_rsub] <= {i_res[1], i_res[0]};
    end
    if (accept) begin
      read_slot_r <= slot_r;
    end
  end

  assign store_wdata = {i_res[1], i_res[0], gather_r};

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    logic write;
    logic read;

    assign write = i_res_valid && i_res_rsub == 2'(RSUBS - 1) && i_res_slot == SLOT_W'(slot);
    assign read  = accept && slot_r == SLOT_W'(slot);

    tdbs_ram_sp #(
        .DEPTH(MAX_ND),
        .WIDTH(STORE_W)
    ) u_store (
        .i_clk  (i_clk),
        .i_en   (write || read),
        .i_we   (write),
        .i_addr (write ? i_res_dop : i_dec.dop),
        .i_wdata(store_wdata),
        .o_rdata(store_rdata[slot])
    );
  end

  assign read_word = store_rdata[read_slot_r];

  // ===========================================================================
  // Held flush
  // ===========================================================================
  // The cell-map writer keeps a flush until it is idle, so beats owed at a
  // short flush still go out with strobes off and the buffer is emptied
  // before the next frame's first cell. No decision is taken meanwhile, and
  // the detection queue is held empty.
  logic cmw_idle;
  logic cm_flush_held_r;
  logic cm_flush;

  assign cm_flush = i_flush || cm_flush_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cm_flush_held_r <= 1'b0;
    end else begin
      cm_flush_held_r <= cm_flush && !cmw_idle;
    end
  end

  // ===========================================================================
  // Decision acceptance
  // ===========================================================================
  state_e                    state_r;
  state_e                    state_nxt;
  logic                      dec_ready_r;
  logic      [    TAG_W-1:0] tag_r;
  logic                      m1_valid_r;
  cfar_dec_t                 m1_dec_r;
  logic                      row_end;
  logic                      block_end;
  logic      [    DOP_W-1:0] last_dop;
  logic                      cmw_room_nxt;
  logic                      cmw_err;
  logic                      det_room_nxt;
  logic      [DET_CNT_W-1:0] det_count;
  logic      [DET_CNT_W-1:0] det_count_nxt;
  logic                      done;

  assign last_dop    = DOP_W'((1 << i_ctx[i_dec.tag].log2_nd) - 1);
  assign row_end     = i_dec.dop == last_dop;
  assign block_end   = row_end && &i_dec.range_bin[LANE_BIT:0];

  // Ready is set a cycle ahead from the next state of everything it waits
  // for, so it sees a flush a cycle late. A decision taken in the first
  // flush cycle is discarded.
  assign o_dec_ready = dec_ready_r;
  assign accept      = i_dec_valid && o_dec_ready && !i_flush;

  always_comb begin
    state_nxt = state_r;
    if (i_flush) begin
      state_nxt = ST_IDLE;
    end else if (accept) begin
      state_nxt = i_dec.last ? ST_CLOSE : ST_RUN;
    end else if (done) begin
      state_nxt = ST_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      dec_ready_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      dec_ready_r <= !cm_flush && state_nxt != ST_CLOSE && i_block_avail_nxt && cmw_room_nxt &&
          det_room_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      slot_r     <= '0;
      m1_valid_r <= 1'b0;
    end else begin
      m1_valid_r <= accept;
      if (accept && block_end) begin
        slot_r <= (slot_r == SLOT_W'(SLOTS - 1)) ? '0 : slot_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      m1_dec_r <= i_dec;
      if (state_r == ST_IDLE) begin
        tag_r <= i_dec.tag;
      end
    end
  end

  assign o_block_merged = accept && block_end;

  // ===========================================================================
  // Cell word
  // ===========================================================================
  logic      [RSUB_W:0] res_index;
  beam_res_t            res;
  cell_t                word;

  assign res_index       = {m1_dec_r.range_bin[RSUB_W-1:0], m1_dec_r.range_bin[LANE_BIT]};
  assign res             = read_word[res_index*RES_W+:RES_W];
  assign word.det        = m1_dec_r.det;
  assign word.alias_conf = res.conf;
  assign word.alias_idx  = res.alias_idx;
  assign word.sine       = res.sine;
  assign word.power      = m1_dec_r.power;

  tdbs_dbf_cmw u_cmw (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (cm_flush),
      .i_start     (accept && state_r == ST_IDLE),
      .i_base      (i_ctx[i_dec.tag].cfg.cmap_base),
      .i_cell_valid(m1_valid_r),
      .i_cell      (word),
      .o_room_nxt  (cmw_room_nxt),
      .o_aw_valid  (o_cm_aw_valid),
      .i_aw_ready  (i_cm_aw_ready),
      .o_aw        (o_cm_aw),
      .o_w_valid   (o_cm_w_valid),
      .i_w_ready   (i_cm_w_ready),
      .o_w         (o_cm_w),
      .i_b_valid   (i_cm_b_valid),
      .i_b_resp    (i_cm_b_resp),
      .o_err       (cmw_err),
      .o_idle      (cmw_idle)
  );

  // ===========================================================================
  // Detections
  // ===========================================================================
  // Each detection waits in a holding register until the next one or the
  // frame's final decision, so that the frame's final detection carries last.
  logic hold_valid_r;
  det_t hold_r;
  logic final_pending_r;
  logic new_det;
  logic push_held;
  logic push_final;
  det_t push_data;
  logic fifo_ready;
  logic det_rst_n;

  assign new_det    = m1_valid_r && m1_dec_r.det;
  assign push_held  = new_det && hold_valid_r;
  assign push_final = final_pending_r && !m1_valid_r && hold_valid_r;

  always_comb begin
    push_data      = hold_r;
    push_data.last = push_final;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      hold_valid_r    <= 1'b0;
      final_pending_r <= 1'b0;
    end else begin
      if (new_det) begin
        hold_valid_r <= 1'b1;
      end else if (push_final) begin
        hold_valid_r <= 1'b0;
      end
      if (m1_valid_r && m1_dec_r.last) begin
        final_pending_r <= 1'b1;
      end else if (!m1_valid_r) begin
        final_pending_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (new_det) begin
      hold_r.tag       <= m1_dec_r.tag;
      hold_r.range_bin <= m1_dec_r.range_bin;
      hold_r.dop       <= m1_dec_r.dop;
      hold_r.word      <= word;
      hold_r.last      <= 1'b0;
    end
  end

  // The queue is emptied with the held flush, so a flush shorter than the
  // queue's drain leaves no detection of the flushed frame for ego.
  assign det_rst_n = i_rst_n && !cm_flush;

  tdbs_fifo #(
      .WIDTH($bits(det_t)),
      .DEPTH(DET_DEPTH)
  ) u_det_fifo (
      .i_clk  (i_clk),
      .i_rst_n(det_rst_n),
      .i_valid(push_held || push_final),
      .o_ready(fifo_ready),
      .i_data (push_data),
      .o_valid(o_det_valid),
      .i_ready(i_det_ready),
      .o_data (o_det),
      .o_count(det_count)
  );

  // A detected decision taken now pushes one detection in the next cycle, so
  // it counts as queued. The two places left serve the next decision, which
  // can push the held detection and then, as the frame's final one, itself.
  always_comb begin
    det_count_nxt = det_count;
    if ((push_held || push_final) && fifo_ready) begin
      det_count_nxt = det_count_nxt + 1'b1;
    end
    if (o_det_valid && i_det_ready) begin
      det_count_nxt = det_count_nxt - 1'b1;
    end
    det_room_nxt = det_count_nxt + DET_CNT_W'(accept && i_dec.det) <= DET_CNT_W'(DET_DEPTH - 2);
  end

  // ===========================================================================
  // Completion
  // ===========================================================================
  assign done = state_r == ST_CLOSE && !m1_valid_r && !hold_valid_r && !final_pending_r &&
      det_count == '0 && cmw_idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_p1_done_valid <= 1'b0;
    end else begin
      o_p1_done_valid <= done && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    o_p1_done_tag <= tag_r;
    o_p1_done_err <= cmw_err;
  end

  assign o_idle = state_r == ST_IDLE && !m1_valid_r && !hold_valid_r && det_count == '0 && cmw_idle;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_store_write_not_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_res_valid && accept |-> i_res_slot != slot_r);

  // Offsets 0 to 3 of one Doppler bin and slot arrive back to back
  logic [   1:0] next_rsub_r;
  logic [DOP_W-1:0] gather_dop_r;
  logic [SLOT_W-1:0] gather_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      next_rsub_r <= '0;
    end else if (i_res_valid) begin
      next_rsub_r <= i_res_rsub + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_res_valid) begin
      gather_dop_r  <= i_res_dop;
      gather_slot_r <= i_res_slot;
    end
  end

  a_store_rsub_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   i_res_valid |-> i_res_rsub == next_rsub_r);

  a_store_one_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   i_res_valid && i_res_rsub != '0 |->
                   i_res_dop == gather_dop_r && i_res_slot == gather_slot_r);

  a_det_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_held || push_final |-> fifo_ready);

  a_one_frame_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && state_r == ST_RUN |-> i_dec.tag == tag_r);

  a_decision_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && state_r == ST_RUN |->
                   {i_dec.range_bin, i_dec.dop} != {m1_dec_r.range_bin, m1_dec_r.dop});

  // cfar may drop a decision offered in a flush cycle or the cycle after
  logic flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
    end else begin
      flush_r <= i_flush;
    end
  end

  a_dec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_dec_valid && !o_dec_ready && !i_flush && !flush_r |=> i_dec_valid && $stable(
      i_dec
  ));

  a_ready_low_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush |=> !o_dec_ready);

  a_hold_takes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cm_flush_held_r |-> !o_dec_ready);

  a_idle_ends_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmw_idle |=> !cm_flush_held_r);

  a_ready_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dec_ready |-> state_r != ST_CLOSE &&
                   det_count + DET_CNT_W'(m1_valid_r && m1_dec_r.det) <= DET_CNT_W'(DET_DEPTH - 2));

  a_det_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_det_valid && !i_det_ready && !cm_flush |=> o_det_valid && $stable(
      o_det
  ));

  a_det_empty_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cm_flush |=> !o_det_valid);

  // Detection queue
  localparam int DET_TOTAL_W = 16;

  logic                   det_pop;
  logic [DET_TOTAL_W-1:0] det_taken_r;
  logic [DET_TOTAL_W-1:0] det_sent_r;
  logic                   det_owed_r;
  logic                   det_sent_any_r;
  logic [BIN_W+DOP_W-1:0] det_key;
  logic [BIN_W+DOP_W-1:0] det_key_r;

  assign det_pop = o_det_valid && i_det_ready;
  assign det_key = {o_det.range_bin, o_det.dop};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || cm_flush) begin
      det_taken_r    <= '0;
      det_sent_r     <= '0;
      det_owed_r     <= 1'b0;
      det_sent_any_r <= 1'b0;
      det_key_r      <= '0;
    end else begin
      det_taken_r <= det_taken_r + DET_TOTAL_W'(new_det);
      det_sent_r  <= det_sent_r + DET_TOTAL_W'(det_pop);
      if (new_det) begin
        det_owed_r <= 1'b1;
      end else if (det_pop && o_det.last) begin
        det_owed_r <= 1'b0;
      end
      if (det_pop) begin
        det_sent_any_r <= !o_det.last;
        det_key_r      <= det_key;
      end
    end
  end

  a_det_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || cm_flush)
                   push_held || push_final |-> det_count < DET_CNT_W'(DET_DEPTH));

  a_det_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) det_pop |-> det_count != '0);

  a_det_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || cm_flush)
                   det_taken_r - det_sent_r ==
                   DET_TOTAL_W'(det_count) + DET_TOTAL_W'(hold_valid_r));

  a_det_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || cm_flush)
                   det_pop && det_sent_any_r |-> det_key > det_key_r);

  a_det_last_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || cm_flush)
                   det_pop && o_det.last |-> state_r == ST_CLOSE && det_count == DET_CNT_W'(1) &&
                   !hold_valid_r);

  a_det_none_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || cm_flush)
                   o_det_valid |-> state_r != ST_IDLE);

  a_done_queue_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   done |-> det_count == '0 && !hold_valid_r && !det_owed_r);
`endif

endmodule
