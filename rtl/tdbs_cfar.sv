// =============================================================================
// tdbs_cfar.sv : NCI, log2 power and OS/CA CFAR
// =============================================================================

module tdbs_cfar
  import tdbs_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  ctx_t      [NUM_CTX-1:0] i_ctx,
    input  logic                    i_soft_reset,
    input  logic                    i_flush,
    input  logic                    i_dop_valid,
    output logic                    o_dop_ready,
    input  dop_smp_t                i_dop,
    output logic                    o_dec_valid,
    input  logic                    i_dec_ready,
    output cfar_dec_t               o_dec,
    output logic                    o_stat_valid,
    output p1_stat_t                o_stat,
    output logic                    o_idle
);

  // ===========================================================================
  // Parameters
  // ===========================================================================
  localparam int unsigned SLOTS = 3;
  localparam int unsigned ROWS = 8;
  localparam int unsigned ROW_WORD_W = ROWS * LOG_W;
  localparam int unsigned NCI_W = 35;
  localparam int unsigned SQ_W = 32;
  localparam int unsigned EXP_W = 6;
  localparam int unsigned STREAM_W = 9;
  localparam int unsigned DEC_DEPTH = 16;
  localparam int unsigned DEC_CNT_W = $clog2(DEC_DEPTH + 1);
  localparam int unsigned BLK_W = COL_W + 1;

  typedef enum logic {
    ST_IDLE,
    ST_RUN
  } state_e;

  // ===========================================================================
  // Frame state
  // ===========================================================================
  state_e             state_r;
  logic               clear;
  logic               accept;
  logic   [TAG_W-1:0] frame_tag_r;
  logic   [TAG_W-1:0] frame_tag_nxt;
  logic   [DOP_W-1:0] nd_mask_r;
  logic   [BLK_W-1:0] blocks_r;
  logic   [      1:0] guard_r;
  logic   [      4:0] rank_k_r;
  logic   [LOG_W-1:0] os_alpha_r;
  logic   [LOG_W-1:0] ca_alpha_r;
  logic   [ CH_W-1:0] last_ch;

  logic   [BLK_W-1:0] in_blk_r;
  logic   [BLK_W-1:0] in_blk_nxt;
  logic   [BLK_W-1:0] blk_written_r;
  logic   [BLK_W-1:0] be_r;
  logic   [BLK_W-1:0] be_done_r;
  logic   [BLK_W-1:0] be_done_nxt;
  logic               ready_r;
  logic               ready_nxt;
  logic               frame_done;

  assign clear  = i_flush || i_soft_reset;
  assign accept = i_dop_valid && ready_r && !clear;

  always_comb begin
    frame_tag_nxt = frame_tag_r;
    if (!i_rst_n || clear) begin
      frame_tag_nxt = '0;
    end else if (state_r == ST_IDLE && accept) begin
      frame_tag_nxt = i_dop.tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      state_r <= ST_IDLE;
    end else if (state_r == ST_IDLE && accept) begin
      state_r <= ST_RUN;
    end else if (frame_done) begin
      state_r <= ST_IDLE;
    end
    frame_tag_r <= frame_tag_nxt;
  end

  // Frame constants are registered from the next tag, so they always match
  // frame_tag_r. The context of a tag holds still while its frame runs.
  always_ff @(posedge i_clk) begin
    nd_mask_r  <= DOP_W'((9'd1 << i_ctx[frame_tag_nxt].log2_nd) - 1'b1);
    blocks_r   <= BLK_W'((10'd1 << i_ctx[frame_tag_nxt].log2_nr) >> 3);
    guard_r    <= i_ctx[frame_tag_nxt].cfg.cfar_guard;
    rank_k_r   <= i_ctx[frame_tag_nxt].cfg.cfar_rank;
    os_alpha_r <= i_ctx[frame_tag_nxt].cfg.cfar_os_alpha;
    ca_alpha_r <= i_ctx[frame_tag_nxt].cfg.cfar_ca_alpha;
  end

  // Block c of the input overwrites the slot of block c-3, which block end
  // c-2 reads last, so it waits until that block end has issued its reads.
  always_comb begin
    in_blk_nxt = in_blk_r;
    if (accept && i_dop.last) begin
      in_blk_nxt = in_blk_r + 1'b1;
    end
    ready_nxt = 1'b1;
    if (state_r == ST_RUN || accept) begin
      ready_nxt = in_blk_nxt < blocks_r && (in_blk_nxt < BLK_W'(2) || be_done_nxt + 1'b1 >= in_blk_nxt);
    end
    if (clear || frame_done) begin
      ready_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear || frame_done) begin
      in_blk_r <= '0;
    end else begin
      in_blk_r <= in_blk_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= ready_nxt;
    end
  end

  assign o_dop_ready = ready_r;

  // ===========================================================================
  // Non-coherent integration
  // ===========================================================================
  logic                         in_valid_r;
  logic [TAG_W-1:0]             in_tag_r;
  logic [      1:0][CPLX_W-1:0] in_lane_r;
  logic [DOP_W-1:0]             in_dop_r;
  logic [      1:0]             in_rsub_r;
  logic [ CH_W-1:0]             in_ch_r;
  logic                         in_last_r;
  logic                         sq_valid_r;
  logic [ SQ_W-1:0]             sq_r       [2] [2];
  logic                         pw_valid_r;
  logic [   SQ_W:0]             pw_r       [2];
  logic [NCI_W-1:0]             acc_r      [2];
  logic                         acc_done_r;
  logic [NCI_W-1:0]             acc_nxt    [2];
  logic [DOP_W-1:0]             meta_dop_r [4];
  logic [      1:0]             meta_rsub_r[4];
  logic [ CH_W-1:0]             meta_ch_r  [3];
  logic                         meta_last_r[4];

  assign last_ch = CH_W'(i_ctx[in_tag_r].cfg.n_tx) * CH_W'(4) - 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      in_valid_r <= 1'b0;
      sq_valid_r <= 1'b0;
      pw_valid_r <= 1'b0;
      acc_done_r <= 1'b0;
    end else begin
      in_valid_r <= accept;
      sq_valid_r <= in_valid_r;
      pw_valid_r <= sq_valid_r;
      acc_done_r <= pw_valid_r && meta_ch_r[1] == last_ch;
    end
  end

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      acc_nxt[lane] = NCI_W'(pw_r[lane]);
      if (meta_ch_r[1] != '0) begin
        acc_nxt[lane] = acc_r[lane] + NCI_W'(pw_r[lane]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      in_tag_r  <= i_dop.tag;
      in_lane_r <= i_dop.lane;
      in_dop_r  <= i_dop.dop;
      in_rsub_r <= i_dop.rsub;
      in_ch_r   <= i_dop.ch;
      in_last_r <= i_dop.last;
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (in_valid_r) begin
        sq_r[lane][0] <= SQ_W'($signed(in_lane_r[lane][15:0]) * $signed(in_lane_r[lane][15:0]));
        sq_r[lane][1] <= SQ_W'($signed(in_lane_r[lane][31:16]) * $signed(in_lane_r[lane][31:16]));
      end
      if (sq_valid_r) begin
        pw_r[lane] <= (SQ_W + 1)'(sq_r[lane][0]) + (SQ_W + 1)'(sq_r[lane][1]);
      end
      if (pw_valid_r) begin
        acc_r[lane] <= acc_nxt[lane];
      end
    end
    if (in_valid_r) begin
      meta_dop_r[0]  <= in_dop_r;
      meta_rsub_r[0] <= in_rsub_r;
      meta_ch_r[0]   <= in_ch_r;
      meta_last_r[0] <= in_last_r;
    end
    for (int i = 1; i < 4; i++) begin
      meta_dop_r[i]  <= meta_dop_r[i-1];
      meta_rsub_r[i] <= meta_rsub_r[i-1];
      meta_last_r[i] <= meta_last_r[i-1];
    end
    for (int i = 1; i < 3; i++) begin
      meta_ch_r[i] <= meta_ch_r[i-1];
    end
  end

  // ===========================================================================
  // log2 in Q8.8
  // ===========================================================================
  logic             log_valid_r;
  logic [EXP_W-1:0] log_exp_r     [2];
  logic [      7:0] log_mant_r    [2];
  logic             log_zero_r    [2];
  logic [EXP_W-1:0] lead          [2];
  logic [NCI_W-1:0] normal        [2];
  logic             unused_normal;
  logic [      7:0] log_frac      [2];
  logic             power_valid_r;
  logic [LOG_W-1:0] power_r       [2];
  logic [DOP_W-1:0] power_dop_r;
  logic [      1:0] power_rsub_r;
  logic             power_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      log_valid_r   <= 1'b0;
      power_valid_r <= 1'b0;
    end else begin
      log_valid_r   <= acc_done_r;
      power_valid_r <= log_valid_r;
    end
  end

  // e is the index of the leading one, m the eight bits below it
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      lead[lane] = '0;
      for (int b = 0; b < NCI_W; b++) begin
        if (acc_r[lane][b]) begin
          lead[lane] = EXP_W'(b);
        end
      end
      normal[lane] = acc_r[lane] << (EXP_W'(NCI_W - 1) - lead[lane]);
    end
    unused_normal = ^{normal[0][NCI_W-1], normal[0][NCI_W-10:0], normal[1][NCI_W-1],
                      normal[1][NCI_W-10:0]};
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (acc_done_r) begin
        log_exp_r[lane]  <= lead[lane];
        log_mant_r[lane] <= normal[lane][NCI_W-2-:8];
        log_zero_r[lane] <= acc_r[lane] == '0;
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_log
    tdbs_log_lut u_lut (
        .i_mant(log_mant_r[lane]),
        .o_frac(log_frac[lane])
    );
  end

  always_ff @(posedge i_clk) begin
    if (log_valid_r) begin
      for (int lane = 0; lane < 2; lane++) begin
        power_r[lane] <= log_zero_r[lane] ? '0 : {2'b00, log_exp_r[lane], log_frac[lane]};
      end
      power_dop_r  <= meta_dop_r[3];
      power_rsub_r <= meta_rsub_r[3];
      power_last_r <= meta_last_r[3];
    end
  end

  // ===========================================================================
  // Row store
  // ===========================================================================
  // A word holds the eight rows of one Doppler bin of one block; lane 0 fills
  // rows 0 to 3 and lane 1 rows 4 to 7.
  logic [     LOG_W-1:0] gather_r  [ROWS];
  logic                  wr_en_r;
  logic [     DOP_W-1:0] wr_addr_r;
  logic [ROW_WORD_W-1:0] wr_data_r;
  logic                  wr_last_r;
  logic [           1:0] wr_slot_r;
  logic [ROW_WORD_W-1:0] wr_word;

  always_comb begin
    wr_word = '0;
    for (int row = 0; row < ROWS; row++) begin
      wr_word[LOG_W*row+:LOG_W] = gather_r[row];
    end
    wr_word[LOG_W*3+:LOG_W] = power_r[0];
    wr_word[LOG_W*7+:LOG_W] = power_r[1];
  end

  always_ff @(posedge i_clk) begin
    if (power_valid_r) begin
      gather_r[3'(power_rsub_r)]      <= power_r[0];
      gather_r[3'(power_rsub_r)+3'd4] <= power_r[1];
    end
    wr_addr_r <= power_dop_r;
    wr_data_r <= wr_word;
    wr_last_r <= power_last_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear || frame_done) begin
      wr_en_r       <= 1'b0;
      wr_slot_r     <= '0;
      blk_written_r <= '0;
    end else begin
      wr_en_r <= power_valid_r && power_rsub_r == 2'd3;
      if (wr_en_r && wr_last_r) begin
        wr_slot_r     <= (wr_slot_r == 2'(SLOTS - 1)) ? '0 : wr_slot_r + 1'b1;
        blk_written_r <= blk_written_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Decision stream
  // ===========================================================================
  // Block end c decides rows 4 to 7 of block c-1 and rows 0 to 3 of block c
  // (row index x = 4 to 11 over the two blocks), plus rows 4 to 7 of the
  // last block (x = 12 to 15) after the final column. Each row streams
  // N_d + 2g + 24 Doppler bins through the OS window, the first 2g + 24 only
  // filling it.
  logic                 issue;
  logic                 engine_ready;
  logic                 credit_ok;
  logic [ STREAM_W-1:0] stream_r;
  logic [ STREAM_W-1:0] stream_last;
  logic [ STREAM_W-1:0] fill_len;
  logic [    DOP_W-1:0] rd_addr_r;
  logic [    DOP_W-1:0] rd_addr;
  logic [    DOP_W-1:0] rd_start;
  logic [          3:0] row_r;
  logic [          3:0] row_last;
  logic [          1:0] slot_b_r;
  logic [          1:0] slot_a;
  logic                 issue_decide;
  logic                 issue_last;
  logic [    DOP_W-1:0] issue_dop;
  logic [DEC_CNT_W-1:0] inflight_r;
  logic [DEC_CNT_W-1:0] fifo_count;
  logic                 push;

  always_comb begin
    fill_len     = STREAM_W'(guard_r) * STREAM_W'(2) + STREAM_W'(24);
    stream_last  = STREAM_W'(nd_mask_r) + fill_len;
    rd_start     = DOP_W'(0) - DOP_W'(guard_r) - DOP_W'(12);
    rd_start     = rd_start & nd_mask_r;
    row_last     = (be_r == blocks_r - 1'b1) ? 4'd15 : 4'd11;
    rd_addr      = (stream_r == '0) ? rd_start : rd_addr_r;
    slot_a       = (slot_b_r == 2'd0) ? 2'(SLOTS - 1) : slot_b_r - 1'b1;
    engine_ready = state_r == ST_RUN && be_r < blocks_r && blk_written_r > be_r;
    credit_ok    = 32'(inflight_r) + 32'(fifo_count) < DEC_DEPTH - 1;
    issue        = engine_ready && credit_ok && !clear;
    issue_decide = stream_r >= fill_len;
    issue_dop    = (rd_addr - DOP_W'(guard_r) - DOP_W'(12)) & nd_mask_r;
    issue_last   = be_r == blocks_r - 1'b1 && row_r == 4'd15 && stream_r == stream_last;

    be_done_nxt  = be_done_r;
    if (issue && stream_r == stream_last && row_r == row_last) begin
      be_done_nxt = be_done_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear || frame_done) begin
      stream_r  <= '0;
      rd_addr_r <= '0;
      row_r     <= 4'd8;
      be_r      <= '0;
      be_done_r <= '0;
      slot_b_r  <= '0;
    end else begin
      be_done_r <= be_done_nxt;
      if (issue) begin
        if (stream_r == stream_last) begin
          stream_r <= '0;
          if (row_r == row_last) begin
            be_r     <= be_r + 1'b1;
            row_r    <= 4'd4;
            slot_b_r <= (slot_b_r == 2'(SLOTS - 1)) ? '0 : slot_b_r + 1'b1;
          end else begin
            row_r <= row_r + 1'b1;
          end
        end else begin
          stream_r  <= stream_r + 1'b1;
          rd_addr_r <= (rd_addr + 1'b1) & nd_mask_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + DEC_CNT_W'(issue && issue_decide) - DEC_CNT_W'(push);
    end
  end

  // Row RAMs, one per block slot. The block being written never shares a
  // slot with the two blocks being decided, so one port is enough.
  logic [ROW_WORD_W-1:0] slot_rdata[SLOTS];
  logic [     SLOTS-1:0] slot_wen;
  logic [     SLOTS-1:0] slot_ren;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    assign slot_wen[s] = wr_en_r && wr_slot_r == 2'(s);
    assign slot_ren[s] = issue && (slot_a == 2'(s) || slot_b_r == 2'(s));

    tdbs_ram_sp #(
        .DEPTH(MAX_ND),
        .WIDTH(ROW_WORD_W)
    ) u_rows (
        .i_clk  (i_clk),
        .i_en   (slot_wen[s] || slot_ren[s]),
        .i_we   (slot_wen[s]),
        .i_addr (slot_wen[s] ? wr_addr_r : rd_addr),
        .i_wdata(wr_data_r),
        .o_rdata(slot_rdata[s])
    );
  end

  // ===========================================================================
  // Cell and range average
  // ===========================================================================
  logic             rd_valid_r;
  logic             rd_decide_r;
  logic             rd_last_r;
  logic [DOP_W-1:0] rd_dop_r;
  logic [      3:0] rd_row_r;
  logic [BIN_W-1:0] rd_bin_r;
  logic [      1:0] rd_slot_a_r;
  logic [      1:0] rd_slot_b_r;
  logic             rd_first_blk_r;
  logic [LOG_W-1:0] column         [16];
  logic [      3:0] neighbour      [ 8];
  logic [      3:0] low_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rd_decide_r    <= issue_decide;
      rd_last_r      <= issue_last;
      rd_dop_r       <= issue_dop;
      rd_row_r       <= row_r;
      rd_bin_r       <= BIN_W'({be_r, 3'b000} + BIN_W'(row_r) - BIN_W'(8));
      rd_slot_a_r    <= slot_a;
      rd_slot_b_r    <= slot_b_r;
      rd_first_blk_r <= be_r == '0;
    end
  end

  // rows of the older block at x = 0 to 7, of the newer one at x = 8 to 15;
  // in block end 0 the rows above the frame clamp to row 0 (x = 8)
  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      column[row]      = slot_rdata[rd_slot_a_r][LOG_W*row+:LOG_W];
      column[ROWS+row] = slot_rdata[rd_slot_b_r][LOG_W*row+:LOG_W];
    end
    low_row = rd_first_blk_r ? 4'd8 : 4'd0;
    for (int i = 0; i < 4; i++) begin
      neighbour[i]   = (rd_row_r - 4'(4 - i) < low_row) ? low_row : rd_row_r - 4'(4 - i);
      neighbour[4+i] = (5'(rd_row_r) + 5'(i + 1) > 5'd15) ? 4'd15 : rd_row_r + 4'(i + 1);
    end
  end

  logic             sel_valid_r;
  logic             sel_decide_r;
  logic             sel_last_r;
  logic [DOP_W-1:0] sel_dop_r;
  logic [BIN_W-1:0] sel_bin_r;
  logic [LOG_W-1:0] sel_cell_r;
  logic [LOG_W-1:0] sel_near_r   [8];
  logic [LOG_W+2:0] near_sum;

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      sel_decide_r <= rd_decide_r;
      sel_last_r   <= rd_last_r;
      sel_dop_r    <= rd_dop_r;
      sel_bin_r    <= rd_bin_r;
      sel_cell_r   <= column[rd_row_r];
      for (int i = 0; i < 8; i++) begin
        sel_near_r[i] <= column[neighbour[i]];
      end
    end
  end

  always_comb begin
    near_sum = '0;
    for (int i = 0; i < 8; i++) begin
      near_sum = near_sum + (LOG_W + 3)'(sel_near_r[i]);
    end
  end

  logic             avg_valid_r;
  logic             avg_decide_r;
  logic             avg_last_r;
  logic [DOP_W-1:0] avg_dop_r;
  logic [BIN_W-1:0] avg_bin_r;
  logic [LOG_W-1:0] avg_cell_r;
  logic [LOG_W-1:0] avg_ca_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      sel_valid_r <= 1'b0;
      avg_valid_r <= 1'b0;
    end else begin
      sel_valid_r <= rd_valid_r;
      avg_valid_r <= sel_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_valid_r) begin
      avg_decide_r <= sel_decide_r;
      avg_last_r   <= sel_last_r;
      avg_dop_r    <= sel_dop_r;
      avg_bin_r    <= sel_bin_r;
      avg_cell_r   <= sel_cell_r;
      avg_ca_r     <= near_sum[LOG_W+2:3];
    end
  end

  // ===========================================================================
  // Ordered-statistic window
  // ===========================================================================
  logic             os_valid;
  logic             os_last;
  logic [DOP_W-1:0] os_dop;
  logic [BIN_W-1:0] os_bin;
  logic [LOG_W-1:0] os_level;
  logic [LOG_W-1:0] os_cell;
  logic [LOG_W-1:0] os_ca;

  tdbs_cfar_order u_order (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_clear (clear),
      .i_guard (guard_r),
      .i_rank_k(rank_k_r),
      .i_valid (avg_valid_r),
      .i_decide(avg_decide_r),
      .i_last  (avg_last_r),
      .i_dop   (avg_dop_r),
      .i_bin   (avg_bin_r),
      .i_cell  (avg_cell_r),
      .i_ca    (avg_ca_r),
      .o_valid (os_valid),
      .o_last  (os_last),
      .o_dop   (os_dop),
      .o_bin   (os_bin),
      .o_level (os_level),
      .o_cell  (os_cell),
      .o_ca    (os_ca)
  );

  // ===========================================================================
  // Rule, cap and output
  // ===========================================================================
  logic             detect;
  logic      [10:0] det_count_r;
  logic      [15:0] det_over_r;
  cfar_dec_t        dec;
  logic             fifo_rst_n;
  logic             dec_taken;
  logic             dec_room;

  always_comb begin
    detect = {1'b0, os_cell} > {1'b0, os_level} + {1'b0, os_alpha_r} &&
        {1'b0, os_cell} > {1'b0, os_ca} + {1'b0, ca_alpha_r};
    push = os_valid;
    dec = '0;
    dec.tag = frame_tag_r;
    dec.range_bin = os_bin;
    dec.dop = os_dop;
    dec.power = os_cell;
    dec.det = detect && det_count_r < 11'(MAX_DET);
    dec.last = os_last;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear || (state_r == ST_IDLE && accept)) begin
      det_count_r <= '0;
      det_over_r  <= '0;
    end else if (push && detect) begin
      if (det_count_r < 11'(MAX_DET)) begin
        det_count_r <= det_count_r + 1'b1;
      end else if (!(&det_over_r)) begin
        det_over_r <= det_over_r + 1'b1;
      end
    end
  end

  assign fifo_rst_n = i_rst_n && !clear;

  tdbs_fifo #(
      .WIDTH($bits(cfar_dec_t)),
      .DEPTH(DEC_DEPTH)
  ) u_dec (
      .i_clk  (i_clk),
      .i_rst_n(fifo_rst_n),
      .i_valid(push),
      .o_ready(dec_room),
      .i_data (dec),
      .o_valid(o_dec_valid),
      .i_ready(i_dec_ready),
      .o_data (o_dec),
      .o_count(fifo_count)
  );

  assign dec_taken  = o_dec_valid && i_dec_ready;
  assign frame_done = dec_taken && o_dec.last && !clear;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stat_valid <= 1'b0;
    end else begin
      o_stat_valid <= frame_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (frame_done) begin
      o_stat.tag       <= frame_tag_r;
      o_stat.det_count <= det_count_r;
      o_stat.det_over  <= det_over_r;
    end
  end

  assign o_idle = state_r == ST_IDLE && !o_dec_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_row_slot_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_wen & slot_ren) == '0);

  a_dop_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_dop_valid && !o_dop_ready && !clear |=> i_dop_valid && $stable(
      i_dop
  ));

  a_dop_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && state_r == ST_RUN |-> i_dop.tag == frame_tag_r);

  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> dec_room);

  a_write_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept |-> in_blk_r < BLK_W'(2) || be_done_r + 1'b1 >= in_blk_r);

  a_read_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> blk_written_r > be_r);

  a_no_write_read_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue && wr_en_r |-> wr_slot_r != slot_b_r && (be_r == '0 || wr_slot_r != slot_a));

  a_stat_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stat_valid |=> !o_stat_valid);
`endif

endmodule
