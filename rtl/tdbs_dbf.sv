// =============================================================================
// tdbs_dbf.sv : calibration, motion correction and beamforming
// =============================================================================

module tdbs_dbf
  import tdbs_pkg::*;
  import tdbs_dbf_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  ctx_t      [NUM_CTX-1:0] i_ctx,
    input  logic                    i_soft_reset,
    input  logic                    i_flush,
    input  logic                    i_tbl_wr_valid,
    input  tbl_wr_t                 i_tbl_wr,
    input  logic                    i_tbl_refresh_valid,
    input  logic                    i_tbl_refresh_bank,
    output logic                    o_tbl_refresh_busy,
    input  logic                    i_dop_valid,
    output logic                    o_dop_ready,
    input  dop_smp_t                i_dop,
    input  logic                    i_dec_valid,
    output logic                    o_dec_ready,
    input  cfar_dec_t               i_dec,
    output logic                    o_cm_aw_valid,
    input  logic                    i_cm_aw_ready,
    output dma_aw_t                 o_cm_aw,
    output logic                    o_cm_w_valid,
    input  logic                    i_cm_w_ready,
    output dma_w_t                  o_cm_w,
    input  logic                    i_cm_b_valid,
    input  logic      [        1:0] i_cm_b_resp,
    output logic                    o_det_valid,
    input  logic                    i_det_ready,
    output det_t                    o_det,
    output logic                    o_p1_done_valid,
    output logic      [  TAG_W-1:0] o_p1_done_tag,
    output logic                    o_p1_done_err,
    output logic                    o_idle
);

  localparam int CNT_W = 3;
  localparam int COL_BINS_LOG2 = 3;

  logic flush;

  assign flush = i_flush || i_soft_reset;

  // ===========================================================================
  // Frame parameters of the arriving sample
  // ===========================================================================
  ctx_t               in_ctx;
  logic [  NTX_W-1:0] n_tx;
  logic [LOG2N_W-1:0] log2_nd;
  logic [  COL_W-1:0] last_col;

  assign in_ctx   = i_ctx[i_dop.tag];
  assign n_tx     = in_ctx.cfg.n_tx;
  assign log2_nd  = in_ctx.log2_nd;
  assign last_col = COL_W'((1 << (in_ctx.log2_nr - LOG2N_W'(COL_BINS_LOG2))) - 1);

  // ===========================================================================
  // Input acceptance
  // ===========================================================================
  // Input of block n waits until block n - 3 is merged, because the result
  // store holds three blocks. After a frame's last column the pipeline
  // drains, so that a new TX count never meets a running hypothesis sequence.
  logic              ready_r;
  logic              accept;
  logic              col_end;
  logic              frame_end;
  logic [ CNT_W-1:0] in_count_r;
  logic [ CNT_W-1:0] in_count_nxt;
  logic [ CNT_W-1:0] written_r;
  logic [ CNT_W-1:0] written_nxt;
  logic [ CNT_W-1:0] merged_r;
  logic [ CNT_W-1:0] merged_nxt;
  logic [SLOT_W-1:0] write_slot_r;
  logic              drain_r;
  logic              drain_nxt;
  logic              col_open_r;
  logic              block_merged;
  logic              block_written;
  logic              block_avail_nxt;
  logic              front_busy;
  logic              beam_busy;
  logic              pick_busy;
  logic              pipe_busy;

  assign accept    = i_dop_valid && ready_r && !flush;
  assign col_end   = accept && i_dop.last;
  assign frame_end = col_end && i_dop.col == last_col;
  assign pipe_busy = front_busy || beam_busy || pick_busy;

  always_comb begin
    in_count_nxt = in_count_r + CNT_W'(col_end);
    written_nxt  = written_r + CNT_W'(block_written);
    merged_nxt   = merged_r + CNT_W'(block_merged);
    drain_nxt    = drain_r;
    if (frame_end) begin
      drain_nxt = 1'b1;
    end else if (drain_r && !pipe_busy) begin
      drain_nxt = 1'b0;
    end
    block_avail_nxt = !flush && written_nxt != merged_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r      <= 1'b0;
      in_count_r   <= '0;
      written_r    <= '0;
      merged_r     <= '0;
      write_slot_r <= '0;
      drain_r      <= 1'b0;
      col_open_r   <= 1'b0;
    end else if (flush) begin
      ready_r      <= 1'b0;
      in_count_r   <= '0;
      written_r    <= '0;
      merged_r     <= '0;
      write_slot_r <= '0;
      drain_r      <= 1'b0;
      col_open_r   <= 1'b0;
    end else begin
      ready_r    <= !drain_nxt && CNT_W'(in_count_nxt - merged_nxt) < CNT_W'(SLOTS);
      in_count_r <= in_count_nxt;
      written_r  <= written_nxt;
      merged_r   <= merged_nxt;
      drain_r    <= drain_nxt;
      if (accept) begin
        col_open_r <= !i_dop.last;
      end
      if (block_written) begin
        write_slot_r <= (write_slot_r == SLOT_W'(SLOTS - 1)) ? '0 : write_slot_r + 1'b1;
      end
    end
  end

  assign o_dop_ready = ready_r;

  // ===========================================================================
  // Calibration word and motion exponent
  // ===========================================================================
  logic [CPLX_W-1:0] cal_word;

  tdbs_dbf_cal u_cal (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tbl_wr_valid (i_tbl_wr_valid),
      .i_tbl_wr       (i_tbl_wr),
      .i_refresh_valid(i_tbl_refresh_valid),
      .i_refresh_bank (i_tbl_refresh_bank),
      .o_refresh_busy (o_tbl_refresh_busy),
      .i_rd_bank      (in_ctx.cal_bank),
      .i_rd_index     (i_dop.ch),
      .o_rd_word      (cal_word)
  );

  // ===========================================================================
  // Beamformer
  // ===========================================================================
  smp_info_t               in_info;
  logic                    front_valid;
  logic signed [ROT_W-1:0] front_u_re  [LANES] [ROTS];
  logic signed [ROT_W-1:0] front_u_im  [LANES] [ROTS];
  smp_info_t               front_info;
  logic                    beam_valid;
  hyp_peak_t               beam_peaks  [LANES] [HYPS];
  cell_info_t              beam_cell;
  logic                    pick_valid;
  beam_res_t               pick_res    [LANES];
  cell_info_t              pick_cell;

  assign in_info.ch                 = i_dop.ch;
  assign in_info.cell_info.tag      = i_dop.tag;
  assign in_info.cell_info.rsub     = i_dop.rsub;
  assign in_info.cell_info.dop      = i_dop.dop;
  assign in_info.cell_info.col_last = i_dop.last;
  assign in_info.cell_info.n_tx     = n_tx;

  tdbs_dbf_front #(
      .SIDE_W($bits(smp_info_t))
  ) u_front (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_clear  (flush),
      .i_valid  (accept),
      .i_x      (i_dop.lane),
      .i_cal    (cal_word),
      .i_dop    (i_dop.dop),
      .i_tx     (i_dop.ch[CH_W-1:RX_W]),
      .i_log2_nd(log2_nd),
      .i_n_tx   (n_tx),
      .i_side   (in_info),
      .o_valid  (front_valid),
      .o_u_re   (front_u_re),
      .o_u_im   (front_u_im),
      .o_side   (front_info),
      .o_busy   (front_busy)
  );

  tdbs_dbf_beam u_beam (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(flush),
      .i_valid(front_valid),
      .i_u_re (front_u_re),
      .i_u_im (front_u_im),
      .i_info (front_info),
      .o_valid(beam_valid),
      .o_peaks(beam_peaks),
      .o_cell (beam_cell),
      .o_busy (beam_busy)
  );

  tdbs_dbf_pick u_pick (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (flush),
      .i_valid (beam_valid),
      .i_peaks (beam_peaks),
      .i_cell  (beam_cell),
      .i_margin(i_ctx[beam_cell.tag].cfg.alias_margin),
      .o_valid (pick_valid),
      .o_res   (pick_res),
      .o_cell  (pick_cell),
      .o_busy  (pick_busy)
  );

  assign block_written = pick_valid && pick_cell.col_last;

  // ===========================================================================
  // Merge, cell map and detections
  // ===========================================================================
  logic merge_idle;

  tdbs_dbf_merge u_merge (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_flush          (flush),
      .i_ctx            (i_ctx),
      .i_res_valid      (pick_valid),
      .i_res_slot       (write_slot_r),
      .i_res_rsub       (pick_cell.rsub),
      .i_res_dop        (pick_cell.dop),
      .i_res            (pick_res),
      .i_block_avail_nxt(block_avail_nxt),
      .o_block_merged   (block_merged),
      .i_dec_valid      (i_dec_valid),
      .o_dec_ready      (o_dec_ready),
      .i_dec            (i_dec),
      .o_cm_aw_valid    (o_cm_aw_valid),
      .i_cm_aw_ready    (i_cm_aw_ready),
      .o_cm_aw          (o_cm_aw),
      .o_cm_w_valid     (o_cm_w_valid),
      .i_cm_w_ready     (i_cm_w_ready),
      .o_cm_w           (o_cm_w),
      .i_cm_b_valid     (i_cm_b_valid),
      .i_cm_b_resp      (i_cm_b_resp),
      .o_det_valid      (o_det_valid),
      .i_det_ready      (i_det_ready),
      .o_det            (o_det),
      .o_p1_done_valid  (o_p1_done_valid),
      .o_p1_done_tag    (o_p1_done_tag),
      .o_p1_done_err    (o_p1_done_err),
      .o_idle           (merge_idle)
  );

  assign o_idle = merge_idle && !pipe_busy && !drain_r && !col_open_r && in_count_r == merged_r;

  // ===========================================================================
  // Unused fields
  // ===========================================================================
  logic unused_fields;

  assign unused_fields = ^{i_ctx, in_ctx, i_dop.first, pick_cell.tag, pick_cell.n_tx, beam_cell.rsub,
                           beam_cell.dop, beam_cell.col_last, beam_cell.n_tx};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_blocks_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
                   CNT_W'(in_count_r - merged_r) <= CNT_W'(SLOTS));

  a_written_before_merged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
                   block_merged |-> written_r != merged_r);

  a_written_not_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || flush)
                   CNT_W'(in_count_r - written_r) <= CNT_W'(SLOTS));

  a_ready_low_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush |=> !o_dop_ready);

  a_ntx_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> n_tx != 2'd0);

  // dfft may drop a sample offered in a flush cycle or the cycle after
  logic flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_r <= 1'b0;
    end else begin
      flush_r <= flush;
    end
  end

  a_dop_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_dop_valid && !o_dop_ready && !flush && !flush_r |=> i_dop_valid && $stable(
      i_dop
  ));
`endif

endmodule
