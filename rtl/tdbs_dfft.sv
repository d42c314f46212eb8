// =============================================================================
// tdbs_dfft.sv : Doppler window and two-lane SDF FFT
// =============================================================================

module tdbs_dfft
  import tdbs_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  ctx_t     [NUM_CTX-1:0] i_ctx,
    input  logic                   i_soft_reset,
    input  logic                   i_flush,
    input  logic                   i_tbl_wr_valid,
    input  tbl_wr_t                i_tbl_wr,
    input  logic                   i_tbl_refresh_valid,
    input  logic                   i_tbl_refresh_bank,
    output logic                   o_tbl_refresh_busy,
    input  logic                   i_col_valid,
    output logic                   o_col_ready,
    input  col_smp_t               i_col,
    output logic                   o_dop_valid,
    input  logic                   i_dop_ready,
    output dop_smp_t               o_dop,
    output logic                   o_sat_valid,
    output logic     [  TAG_W-1:0] o_sat_tag,
    output logic     [       15:0] o_sat_count,
    output logic                   o_idle
);

  // ===========================================================================
  // Parameters and types
  // ===========================================================================
  localparam int unsigned STAGES = DFFT_STAGES;
  localparam int unsigned LAST_POS = STAGES - 1;
  localparam int unsigned MAX_STREAMS = 4 * MAX_CH;
  localparam int unsigned STREAM_W = 6;
  localparam int unsigned DATA_W = 18;
  localparam int unsigned WORD_W = 4 * DATA_W;
  localparam int unsigned WIDE_W = DATA_W + 4;
  localparam int unsigned WIN_DEPTH = MAX_ND;
  localparam int unsigned LAT_W = 15;
  localparam int unsigned PRE_LAT = 4;
  localparam int unsigned OUT_DEPTH = 5;
  localparam int unsigned SETUP_CYCLES = 3;
  localparam int unsigned SETTLE_CYCLES = 4;
  localparam int unsigned ADDR_MAX_W = $clog2(128 * MAX_STREAMS);
  localparam int unsigned SUM_W = 16;

  localparam logic [1:0] ROT_NONE = 2'd0;
  localparam logic [1:0] ROT_MINUS_J = 2'd1;
  localparam logic [1:0] ROT_TWIDDLE = 2'd2;
  localparam logic [1:0] ROT_LONE = 2'd3;

  typedef logic signed [DATA_W-1:0] data_t;
  typedef data_t [1:0] cplx_t;
  typedef cplx_t [1:0] lanes_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_RUN,
    ST_DRAIN,
    ST_DONE
  } state_e;

  // Registers between the window product and stage POS
  function automatic int unsigned rot_latency(int unsigned pos);
    return (pos % 2 == 1 && pos < LAST_POS) ? 4 : 1;
  endfunction

  function automatic int unsigned regs_before(int unsigned pos);
    int unsigned total;
    total = PRE_LAT;
    for (int unsigned i = 0; i < pos; i++) begin
      total += 1 + rot_latency(i);
    end
    return total;
  endfunction

  function automatic int unsigned delay_depth(int unsigned pos);
    return (1 << (LAST_POS - pos)) * MAX_STREAMS;
  endfunction

  // ===========================================================================
  // Frame state
  // ===========================================================================
  state_e                   state_r;
  state_e                   state_nxt;
  logic                     clear;
  logic   [            1:0] setup_cnt_r;
  logic   [            2:0] settle_cnt_r;
  logic   [      TAG_W-1:0] tag_r;
  logic   [      NTX_W-1:0] ntx_r;
  logic   [    LOG2N_W-1:0] nd_log_r;
  logic   [    LOG2N_W-1:0] nr_log_r;
  logic   [DFFT_STAGES-1:0] scale_r;
  logic                     bank_r;
  logic   [   STREAM_W-1:0] streams_r;
  logic   [       CH_W-1:0] channels_r;
  logic   [      DOP_W-1:0] nd_mask_r;
  logic   [      COL_W-1:0] last_col_r;

  // per-stage frame constants
  logic   [     STAGES-1:0] active_r;
  logic   [     STAGES-1:0] stage_scale_r;
  logic   [            1:0] rot_r           [STAGES];
  logic   [ ADDR_MAX_W-1:0] delay_last_r    [STAGES];
  logic   [      LAT_W-1:0] delay_lat_r     [STAGES];
  logic   [      LAT_W-1:0] out_lat_r;

  logic                     accept;
  logic                     drain_step;
  logic                     advance;
  logic                     frame_end;
  logic                     drain_end;
  logic                     out_ready_nxt;
  logic                     out_ready_later;
  logic   [      LAT_W-1:0] adv_r;
  logic   [      LAT_W-1:0] drain_r;

  assign clear = i_flush || i_soft_reset;

  // An advance is issued here and taken by the datapath one cycle later, so
  // every datapath enable comes from a register and not from i_col_valid or
  // i_flush. A column accepted in a clear cycle issues no advance.
  always_comb begin
    accept     = i_col_valid && o_col_ready;
    drain_step = state_r == ST_DRAIN && out_ready_nxt;
    advance    = !clear && (accept || drain_step);
    frame_end  = accept && i_col.last && i_col.col == last_col_r;
    drain_end  = drain_step && drain_r == out_lat_r - 1'b1;

    state_nxt  = state_r;
    case (state_r)
      ST_IDLE: begin
        if (i_col_valid) begin
          state_nxt = ST_SETUP;
        end
      end
      ST_SETUP: begin
        if (setup_cnt_r == 2'(SETUP_CYCLES - 1)) begin
          state_nxt = ST_RUN;
        end
      end
      ST_RUN: begin
        if (frame_end) begin
          state_nxt = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (drain_end) begin
          state_nxt = ST_DONE;
        end
      end
      default: begin
        if (settle_cnt_r == 3'(SETTLE_CYCLES) && !o_dop_valid) begin
          state_nxt = ST_IDLE;
        end
      end
    endcase
    if (clear) begin
      state_nxt = ST_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      setup_cnt_r  <= '0;
      settle_cnt_r <= '0;
    end else begin
      state_r <= state_nxt;
      setup_cnt_r <= (state_r == ST_SETUP) ? setup_cnt_r + 1'b1 : '0;
      if (state_r != ST_DONE) begin
        settle_cnt_r <= '0;
      end else if (settle_cnt_r != 3'(SETTLE_CYCLES)) begin
        settle_cnt_r <= settle_cnt_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE && i_col_valid) begin
      tag_r <= i_col.tag;
    end
  end

  // Frame constants, set during SETUP: context fields first, then the
  // per-stage roles, delay lengths and latencies derived from them.
  logic [SUM_W-1:0] stream_half_sum[STAGES];
  logic [LAT_W-1:0] stream_all_sum;

  // S is 16 N_tx, so each product by S is a shift and at most one add
  function automatic logic [SUM_W-1:0] times_streams(input logic [1:0] tx_count,
                                                     input logic [SUM_W-1:0] value);
    logic [SUM_W-1:0] sum;
    sum = tx_count[0] ? value : '0;
    if (tx_count[1]) begin
      sum = sum + (value << 1);
    end
    return sum << 4;
  endfunction

  always_comb begin
    for (int k = 0; k < STAGES; k++) begin
      stream_half_sum[k] = '0;
      if (active_r[k]) begin
        // S * (N_d - 2^(7-k)): delay lines up to and including stage k
        stream_half_sum[k] = times_streams(
            streams_r[5:4], SUM_W'(nd_mask_r) + SUM_W'(1) - (SUM_W'(1) << (LAST_POS - k)));
      end
    end
    stream_all_sum = LAT_W'(times_streams(streams_r[5:4], SUM_W'(nd_mask_r)));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ntx_r         <= '0;
      nd_log_r      <= '0;
      nr_log_r      <= '0;
      scale_r       <= '0;
      bank_r        <= 1'b0;
      streams_r     <= '0;
      channels_r    <= '0;
      nd_mask_r     <= '0;
      last_col_r    <= '0;
      active_r      <= '0;
      stage_scale_r <= '0;
      out_lat_r     <= '0;
      for (int k = 0; k < STAGES; k++) begin
        rot_r[k]        <= ROT_NONE;
        delay_last_r[k] <= '0;
        delay_lat_r[k]  <= '0;
      end
    end else begin
      if (state_r == ST_SETUP && setup_cnt_r == 2'd0) begin
        ntx_r    <= i_ctx[tag_r].cfg.n_tx;
        nd_log_r <= i_ctx[tag_r].log2_nd;
        nr_log_r <= i_ctx[tag_r].log2_nr;
        scale_r  <= i_ctx[tag_r].cfg.dfft_scale;
        bank_r   <= i_ctx[tag_r].dwin_bank;
      end
      if (state_r == ST_SETUP && setup_cnt_r == 2'd1) begin
        streams_r  <= STREAM_W'(ntx_r) << 4;
        channels_r <= CH_W'(ntx_r) << 2;
        nd_mask_r  <= DOP_W'((9'd1 << nd_log_r) - 1'b1);
        last_col_r <= COL_W'(((10'd1 << nr_log_r) >> 3) - 1'b1);
        for (int k = 0; k < STAGES; k++) begin
          active_r[k]      <= k >= STAGES - int'(nd_log_r);
          stage_scale_r[k] <= 1'b0;
          rot_r[k]         <= ROT_NONE;
          // even positions open a pair at every size, and an odd position
          // that runs stage 0 is the lone stage
          if (k >= STAGES - int'(nd_log_r)) begin
            stage_scale_r[k] <= scale_r[k-(STAGES-int'(nd_log_r))];
            if (k % 2 == 0 && k != LAST_POS) begin
              rot_r[k] <= ROT_MINUS_J;
            end else if (k == STAGES - int'(nd_log_r)) begin
              rot_r[k] <= ROT_LONE;
            end else if (k != LAST_POS) begin
              rot_r[k] <= ROT_TWIDDLE;
            end
          end
        end
      end
      if (state_r == ST_SETUP && setup_cnt_r == 2'd2) begin
        for (int k = 0; k < STAGES; k++) begin
          delay_last_r[k] <= ADDR_MAX_W'((ADDR_MAX_W'(streams_r) << (LAST_POS - k)) - 1'b1);
          delay_lat_r[k]  <= LAT_W'(regs_before(k)) + LAT_W'(stream_half_sum[k]);
        end
        out_lat_r <= LAT_W'(regs_before(STAGES)) + LAT_W'(stream_all_sum);
      end
    end
  end

  // Advance counters: adv_r counts advances issued since the frame started,
  // drain_r those since its last input. Both saturate, which is far above
  // every latency they are compared with.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear || state_r == ST_SETUP) begin
      adv_r   <= '0;
      drain_r <= '0;
    end else if (advance) begin
      if (!(&adv_r)) begin
        adv_r <= adv_r + 1'b1;
      end
      if (state_r == ST_DRAIN && !(&drain_r)) begin
        drain_r <= drain_r + 1'b1;
      end
    end
  end

  // Input position counters
  logic [   DOP_W-1:0] in_loop_r;
  logic [STREAM_W-1:0] in_stream_r;
  logic [         1:0] in_rsub_r;
  logic [    CH_W-1:0] in_ch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear || state_r == ST_SETUP) begin
      in_loop_r   <= '0;
      in_stream_r <= '0;
      in_rsub_r   <= '0;
      in_ch_r     <= '0;
    end else if (advance) begin
      if (in_stream_r == streams_r - 1'b1) begin
        in_stream_r <= '0;
        in_loop_r   <= (in_loop_r == nd_mask_r) ? '0 : in_loop_r + 1'b1;
      end else begin
        in_stream_r <= in_stream_r + 1'b1;
      end
      if (in_ch_r == channels_r - 1'b1) begin
        in_ch_r   <= '0;
        in_rsub_r <= in_rsub_r + 1'b1;
      end else begin
        in_ch_r <= in_ch_r + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Advance registers
  // ===========================================================================
  logic                          en_r;
  logic                          col_real_r;
  logic                          win_read_r;
  logic [ DOP_W-1:0]             col_pos_r;
  logic [       1:0][CPLX_W-1:0] col_lanes_r;
  logic [STAGES-1:0]             delay_real_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r       <= 1'b0;
      col_real_r <= 1'b0;
      win_read_r <= 1'b0;
    end else begin
      en_r       <= advance;
      col_real_r <= accept;
      win_read_r <= !clear && accept && in_stream_r == '0;
    end
  end

  // A drain advance feeds zeros
  always_ff @(posedge i_clk) begin
    col_pos_r   <= in_loop_r;
    col_lanes_r <= accept ? i_col.lane : '0;
  end

  // ===========================================================================
  // Doppler window table
  // ===========================================================================
  logic signed [15:0] win_coef;

  tdbs_dfft_window #(
      .DEPTH(WIN_DEPTH)
  ) u_window (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tbl_wr_valid (i_tbl_wr_valid),
      .i_tbl_wr       (i_tbl_wr),
      .i_refresh_valid(i_tbl_refresh_valid),
      .i_refresh_bank (i_tbl_refresh_bank),
      .o_refresh_busy (o_tbl_refresh_busy),
      .i_rd_en        (win_read_r),
      .i_rd_bank      (bank_r),
      .i_rd_index     (col_pos_r),
      .o_coef         (win_coef)
  );

  // ===========================================================================
  // Window multiply
  // ===========================================================================
  // in_r -> mul_in_r (coefficient joins) -> prod_r -> a0_r, all on advances
  logic signed [SAMPLE_W-1:0] in_r       [2][2];
  logic signed [SAMPLE_W-1:0] mul_in_r   [2][2];
  logic signed [        15:0] coef_r;
  logic signed [        31:0] prod_r     [2][2];
  lanes_t                     a0_r;
  logic        [   DOP_W-1:0] in_pos_r;
  logic        [   DOP_W-1:0] mul_pos_r;
  logic        [   DOP_W-1:0] prod_pos_r;
  logic        [   DOP_W-1:0] a0_pos_r;
  logic        [         3:0] pre_real_r;
  logic        [         2:0] win_sat_r;
  lanes_t                     a0_nxt;
  logic        [         2:0] win_sat;
  logic signed [  WIDE_W-1:0] rounded;

  always_ff @(posedge i_clk) begin
    if (en_r) begin
      for (int lane = 0; lane < 2; lane++) begin
        in_r[lane][0] <= col_lanes_r[lane][SAMPLE_W-1:0];
        in_r[lane][1] <= col_lanes_r[lane][CPLX_W-1:SAMPLE_W];
        for (int part = 0; part < 2; part++) begin
          mul_in_r[lane][part] <= in_r[lane][part];
          prod_r[lane][part]   <= mul_in_r[lane][part] * coef_r;
        end
      end
      coef_r     <= win_coef;
      a0_r       <= a0_nxt;
      in_pos_r   <= col_pos_r;
      mul_pos_r  <= in_pos_r;
      prod_pos_r <= mul_pos_r;
      a0_pos_r   <= prod_pos_r;
    end
  end

  // a_0 = sat_18(rnd_13(x * w))
  always_comb begin
    a0_nxt  = '0;
    win_sat = '0;
    rounded = '0;
    for (int lane = 0; lane < 2; lane++) begin
      for (int part = 0; part < 2; part++) begin
        rounded = WIDE_W'((33'(prod_r[lane][part]) + 33'sd4096) >>> 13);
        if (!(&rounded[WIDE_W-1:DATA_W-1]) && |rounded[WIDE_W-1:DATA_W-1]) begin
          a0_nxt[lane][part] = rounded[WIDE_W-1] ? data_t'(1 << (DATA_W - 1)) :
              data_t'((1 << (DATA_W - 1)) - 1);
          if (en_r && pre_real_r[2]) begin
            win_sat = win_sat + 1'b1;
          end
        end else begin
          a0_nxt[lane][part] = rounded[DATA_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      pre_real_r <= '0;
      win_sat_r  <= '0;
    end else begin
      if (en_r) begin
        pre_real_r <= {pre_real_r[2:0], col_real_r};
      end
      win_sat_r <= win_sat;
    end
  end

  // ===========================================================================
  // Butterfly stages
  // ===========================================================================
  logic [WORD_W-1:0] stage_x     [STAGES+1];
  logic [ DOP_W-1:0] stage_pos   [STAGES+1];
  logic              stage_real  [STAGES+1];
  logic [       3:0] stage_sat   [  STAGES];
  logic              delay_real  [  STAGES];
  logic              stage_start;

  assign stage_x[0]    = WORD_W'(a0_r);
  assign stage_pos[0]  = a0_pos_r;
  assign stage_real[0] = pre_real_r[3];
  assign stage_start   = state_r == ST_SETUP;

  // realness of the sample leaving each delay line at the issued advance
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < STAGES; k++) begin
      delay_real_r[k] <= adv_r >= delay_lat_r[k] && drain_r < delay_lat_r[k];
    end
  end

  for (genvar k = 0; k < STAGES; k++) begin : g_stage
    localparam int unsigned ADDR_W = $clog2(delay_depth(k));

    assign delay_real[k] = delay_real_r[k];

    tdbs_dfft_stage #(
        .POS        (k),
        .MAX_STREAMS(MAX_STREAMS)
    ) u_stage (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_clear     (clear),
        .i_start     (stage_start),
        .i_en_nxt    (advance),
        .i_active    (active_r[k]),
        .i_rot       (rot_r[k]),
        .i_scale     (stage_scale_r[k]),
        .i_delay_last(delay_last_r[k][ADDR_W-1:0]),
        .i_delay_real(delay_real[k]),
        .i_x         (stage_x[k]),
        .i_pos       (stage_pos[k]),
        .i_real      (stage_real[k]),
        .o_y         (stage_x[k+1]),
        .o_pos       (stage_pos[k+1]),
        .o_real      (stage_real[k+1]),
        .o_sat       (stage_sat[k])
    );

    if (ADDR_W < ADDR_MAX_W) begin : g_unused
      logic unused_delay_bits;
      assign unused_delay_bits = ^delay_last_r[k][ADDR_MAX_W-1:ADDR_W];
    end
  end

  // ===========================================================================
  // Output rounding and order
  // ===========================================================================
  logic       out_push;
  logic [2:0] out_sat_r;

  assign out_push = en_r && stage_real[STAGES];

  tdbs_dfft_out #(
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear      (clear),
      .i_start      (state_r == ST_SETUP),
      .i_tag        (tag_r),
      .i_nd_log     (nd_log_r),
      .i_nd_mask    (nd_mask_r),
      .i_channels   (channels_r),
      .i_push       (out_push),
      .i_push_nxt   (advance),
      .i_y          (stage_x[STAGES]),
      .i_pos        (stage_pos[STAGES]),
      .o_ready_nxt  (out_ready_nxt),
      .o_ready_later(out_ready_later),
      .o_sat        (out_sat_r),
      .o_dop_valid  (o_dop_valid),
      .i_dop_ready  (i_dop_ready),
      .o_dop        (o_dop)
  );

  // Column ready, low unless the queue can take the accepted column's advance
  // even if the advance already issued pushes too
  logic col_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_ready_r <= 1'b0;
    end else begin
      col_ready_r <= !clear && state_nxt == ST_RUN && out_ready_later;
    end
  end

  assign o_col_ready = col_ready_r;
  assign o_idle      = state_r == ST_IDLE && !o_dop_valid;

  // ===========================================================================
  // Saturation count
  // ===========================================================================
  logic [ 6:0] sat_sum_r;
  logic [ 6:0] sat_sum;
  logic [16:0] sat_total;
  logic [15:0] sat_count_r;
  logic        sat_valid_r;

  always_comb begin
    sat_sum = 7'(win_sat_r) + 7'(out_sat_r);
    for (int k = 0; k < STAGES; k++) begin
      sat_sum = sat_sum + 7'(stage_sat[k]);
    end
    sat_total = 17'(sat_count_r) + 17'(sat_sum_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear || state_r == ST_SETUP) begin
      sat_sum_r   <= '0;
      sat_count_r <= '0;
    end else begin
      sat_sum_r   <= sat_sum;
      sat_count_r <= sat_total[16] ? 16'hFFFF : sat_total[15:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sat_valid_r <= 1'b0;
    end else begin
      sat_valid_r <= !clear && state_r == ST_DONE && state_nxt == ST_IDLE;
    end
  end

  assign o_sat_valid = sat_valid_r;
  assign o_sat_tag   = tag_r;
  assign o_sat_count = sat_count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_streams_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) streams_r[3:0] == '0);

  a_col_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && !clear && state_r == ST_RUN |->
                   i_col.loop == in_loop_r && i_col.rsub == in_rsub_r && i_col.ch == in_ch_r);

  a_col_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && !clear && state_r == ST_RUN |-> i_col.tag == tag_r);

  a_col_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && !clear && state_r == ST_RUN |->
                   i_col.first == (in_loop_r == '0 && in_stream_r == '0));

  // The cube may drop a column offered in a flush cycle or the cycle after
  logic clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= 1'b0;
    end else begin
      clear_r <= clear;
    end
  end

  a_col_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_col_valid && !o_col_ready && !clear && !clear_r |=> i_col_valid && $stable(
      i_col
  ));

  a_ready_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_col_ready |-> state_r == ST_RUN);

  a_ready_low_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear |=> !o_col_ready);

  a_drain_only_after_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_DRAIN |-> !accept);

  a_no_advance_in_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_SETUP |-> !en_r);

  a_clear_stops_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear |=> !en_r);

  a_sat_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sat_valid |=> !o_sat_valid);
`endif

endmodule
