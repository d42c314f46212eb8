// =============================================================================
// tdbs_ingest.sv : tuser decode, sequence check and event records
// =============================================================================

// Every arriving beat is decided in one cycle and leaves one event record
// that lists, in stream order, the items it produces (chirp closes, MISSING
// runs, frame ends, the DATA beat). An expander sends the items one a cycle.
// A MISSING item carries a run length in its index, so a gap of any size
// costs one item. A record that keeps a frame acquiring needs two free
// entries, which always leaves room for the FRAME_END of an overflow drop.
//
// A frame start is decided a cycle before its registered o_frame_start
// pulse, and ctl's answer (i_start_ok, i_start_tag) is applied in the pulse
// cycle, so no input reaches an output without a register. The record of the
// deciding cycle waits in a register for that answer before it is queued.
module tdbs_ingest
  import tdbs_pkg::*;
  import tdbs_ingest_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic      [    TIME_W-1:0] i_time_ns,
    input  logic                       i_axis_tvalid,
    output logic                       o_axis_tready,
    input  logic      [AXI_DATA_W-1:0] i_axis_tdata,
    input  logic      [   TUSER_W-1:0] i_axis_tuser,
    input  logic                       i_soft_reset,
    input  logic                       i_discard_all,
    input  logic                       i_enable,
    input  cfg_t                       i_next_cfg,
    input  logic                       i_start_ok,
    input  logic      [     TAG_W-1:0] i_start_tag,
    output logic                       o_frame_start,
    input  logic                       i_acq_drop,
    output logic                       o_overflow_valid,
    output logic      [     TAG_W-1:0] o_overflow_tag,
    output logic                       o_frame_end_valid,
    output acq_stat_t                  o_frame_end_stat,
    output logic                       o_acquiring,
    output logic                       o_beat_valid,
    input  logic                       i_beat_ready,
    output ing_beat_t                  o_beat
);

  localparam int unsigned CNT_W = ING_CNT_W;
  localparam int unsigned GAP_W = 24;
  localparam int unsigned POS_W = ING_POS_W;
  localparam int unsigned SHIFT_W = ING_SHIFT_W;
  localparam logic [GAP_W-1:0] MIN_GAP = GAP_W'(16);
  localparam logic signed [SAMPLE_W-1:0] CLIP_HIGH = 16'sh7FFF;
  localparam logic signed [SAMPLE_W-1:0] CLIP_LOW = 16'sh8000;

  typedef enum logic [1:0] {
    MODE_IDLE,
    MODE_ACQ,
    MODE_DISCARD
  } mode_e;


  // ===========================================================================
  // Input register
  // ===========================================================================
  logic                          s0_valid_r;
  logic                          s0_start_r;
  logic [LOOP_W-1:0]             s0_loop_r;
  logic [  TX_W-1:0]             s0_tx_r;
  logic                          s0_crc_r;
  logic [NUM_RX-1:0][CPLX_W-1:0] s0_data_r;
  logic [NUM_RX-1:0]             s0_clip_r;
  logic [NUM_RX-1:0]             clip_in;

  logic                          tready_r;
  logic                          unused_next_cfg;

  assign unused_next_cfg = ^i_next_cfg;

  // raw I or Q at full scale
  always_comb begin
    for (int r = 0; r < NUM_RX; r++) begin
      clip_in[r] = i_axis_tdata[r*CPLX_W+:SAMPLE_W] == CLIP_HIGH
          || i_axis_tdata[r*CPLX_W+:SAMPLE_W] == CLIP_LOW
          || i_axis_tdata[r*CPLX_W+SAMPLE_W+:SAMPLE_W] == CLIP_HIGH
          || i_axis_tdata[r*CPLX_W+SAMPLE_W+:SAMPLE_W] == CLIP_LOW;
    end
  end

  // Ready follows the soft reset a cycle late. The top holds it low in
  // reset, so it resets high to accept from the first cycle after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tready_r <= 1'b1;
    end else begin
      tready_r <= !i_soft_reset;
    end
  end

  assign o_axis_tready = tready_r;

  // a beat taken in the first soft-reset cycle is discarded here
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_reset) begin
      s0_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= i_axis_tvalid && tready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s0_start_r <= i_axis_tuser[TUSER_START];
    s0_loop_r  <= i_axis_tuser[TUSER_LOOP_LSB+:LOOP_W];
    s0_tx_r    <= i_axis_tuser[TUSER_TX_LSB+:TX_W];
    s0_crc_r   <= i_axis_tuser[TUSER_CRC];
    s0_data_r  <= i_axis_tdata;
    s0_clip_r  <= clip_in;
  end

  // ===========================================================================
  // Frame and chirp state
  // ===========================================================================
  mode_e                                    mode_r;
  mode_e                                    mode_nxt;
  logic        [      TAG_W-1:0]            tag_r;
  logic        [      TAG_W-1:0]            tag_nxt;
  logic        [       NS_W-1:0]            ns_r;
  logic        [       NS_W-1:0]            ns_nxt;
  logic        [       NL_W-1:0]            nl_r;
  logic        [       NL_W-1:0]            nl_nxt;
  logic        [      NTX_W-1:0]            ntx_r;
  logic        [      NTX_W-1:0]            ntx_nxt;
  logic        [      GAP_W-1:0]            gap_r;
  logic        [      GAP_W-1:0]            gap_nxt;
  logic        [      CNT_W-1:0]            max_missing_r;
  logic        [      CNT_W-1:0]            max_missing_nxt;
  logic        [    SHIFT_W-1:0]            dc_shift_r;
  logic        [    SHIFT_W-1:0]            dc_shift_nxt;
  logic                                     dc_clear_r;
  logic                                     dc_clear_nxt;
  logic        [      CNT_W-1:0]            thresh_r;
  logic        [      CNT_W-1:0]            thresh_nxt;

  logic        [      POS_W-1:0]            p_last_r;
  logic        [      POS_W-1:0]            p_last_nxt;
  logic        [     LOOP_W-1:0]            last_loop_r;
  logic        [     LOOP_W-1:0]            last_loop_nxt;
  logic        [       TX_W-1:0]            last_tx_r;
  logic        [       TX_W-1:0]            last_tx_nxt;

  logic                                     open_r;
  logic                                     open_nxt;
  logic        [       NS_W-1:0]            beats_r;
  logic        [       NS_W-1:0]            beats_nxt;
  logic                                     long_r;
  logic                                     long_nxt;
  logic                                     crc_r;
  logic                                     crc_nxt;
  logic        [     NUM_RX-1:0][CNT_W-1:0] clip_r;
  logic        [     NUM_RX-1:0][CNT_W-1:0] clip_nxt;

  logic        [      CNT_W-1:0]            missing_r;
  logic        [      CNT_W-1:0]            missing_nxt;
  logic        [      CNT_W-1:0]            crc_count_r;
  logic        [      CNT_W-1:0]            crc_count_nxt;
  logic        [      CNT_W-1:0]            short_long_r;
  logic        [      CNT_W-1:0]            short_long_nxt;
  logic        [      CNT_W-1:0]            duplicate_r;
  logic        [      CNT_W-1:0]            duplicate_nxt;
  logic        [      CNT_W-1:0]            sat_rx_r;
  logic        [      CNT_W-1:0]            sat_rx_nxt;
  logic        [      CNT_W-1:0]            pending_dup_r;
  logic        [      CNT_W-1:0]            pending_dup_nxt;

  logic        [      GAP_W-1:0]            gap_count_r;
  logic        [      GAP_W-1:0]            gap_count_nxt;
  logic                                     armed_r;
  logic                                     armed_nxt;

  // ===========================================================================
  // Decision
  // ===========================================================================
  ing_record_t                              rec;
  logic                                     push;
  logic        [QUEUE_CNT_W-1:0]            queue_count;
  logic        [QUEUE_CNT_W-1:0]            queue_free;
  logic                                     queue_ready;

  logic                                     beat;
  logic                                     start;
  logic                                     is_origin;
  logic        [      GAP_W-1:0]            gap_limit;
  logic                                     timeout;
  logic                                     gap_due_r;
  logic                                     gap_due_nxt;
  logic        [      POS_W-1:0]            p_new;
  logic        [      POS_W-1:0]            p_next;
  logic        [      POS_W-1:0]            frame_last;
  logic        [     LOOP_W-1:0]            next_loop;
  logic        [       TX_W-1:0]            next_tx;
  logic                                     is_last_index;
  logic                                     next_cfg_ok;
  logic        [      POS_W-1:0]            p_start;
  logic                                     can_start;
  logic                                     closed_zero;
  logic        [     NUM_RX-1:0]            closed_sat;
  logic                                     ended;
  logic                                     end_drop_missing;
  logic                                     overflow;
  logic                                     started;
  acq_stat_t                                end_stat;

  logic                                     start_r;
  logic                                     push_r;
  ing_record_t                              rec_r;
  ing_record_t                              rec_out;
  logic                                     push_out;
  logic                                     start_take;
  logic                                     acq_drop;
  mode_e                                    mode_cur;
  logic        [      TAG_W-1:0]            tag_cur;
  logic        [      CNT_W-1:0]            duplicate_cur;
  logic        [      CNT_W-1:0]            pending_dup_cur;
  logic                                     dc_clear_cur;
  logic                                     dc_change;

  // ===========================================================================
  // Start answer
  // ===========================================================================
  // The frame started last cycle takes ctl's answer of this cycle. ctl's
  // acq_drop of this cycle is for the frame before that start.
  always_comb begin
    start_take      = start_r && i_start_ok;
    acq_drop        = i_acq_drop && !start_r;
    mode_cur        = mode_r;
    tag_cur         = tag_r;
    duplicate_cur   = duplicate_r;
    pending_dup_cur = pending_dup_r;
    dc_clear_cur    = dc_clear_r;
    if (start_r) begin
      mode_cur = i_start_ok ? MODE_ACQ : MODE_DISCARD;
    end
    if (start_take) begin
      tag_cur         = i_start_tag;
      duplicate_cur   = pending_dup_r;
      pending_dup_cur = '0;
      dc_clear_cur    = 1'b0;
    end

    // a refused start keeps only the A part of its record
    rec_out = rec_r;
    if (start_take) begin
      rec_out.tag_b = i_start_tag;
    end else if (start_r) begin
      rec_out.items[IT_MS2] = 1'b0;
      rec_out.items[IT_DT]  = 1'b0;
    end
    push_out = push_r && rec_out.items != '0;
  end

  always_comb begin
    mode_nxt = mode_cur;
    tag_nxt = tag_cur;
    ns_nxt = ns_r;
    nl_nxt = nl_r;
    ntx_nxt = ntx_r;
    gap_nxt = gap_r;
    max_missing_nxt = max_missing_r;
    dc_shift_nxt = dc_shift_r;
    dc_clear_nxt = dc_clear_cur;
    thresh_nxt = thresh_r;
    p_last_nxt = p_last_r;
    last_loop_nxt = last_loop_r;
    last_tx_nxt = last_tx_r;
    open_nxt = open_r;
    beats_nxt = beats_r;
    long_nxt = long_r;
    crc_nxt = crc_r;
    clip_nxt = clip_r;
    missing_nxt = missing_r;
    crc_count_nxt = crc_count_r;
    short_long_nxt = short_long_r;
    duplicate_nxt = duplicate_cur;
    sat_rx_nxt = sat_rx_r;
    pending_dup_nxt = pending_dup_cur;
    armed_nxt = armed_r;

    rec = '0;
    rec.tag_a = tag_cur;
    rec.tag_b = tag_cur;
    rec.dc_shift = dc_shift_r;
    rec.data = s0_data_r;
    rec.data_loop = last_loop_r;
    rec.data_tx = last_tx_r;
    rec.data_index = beats_r;
    ended = 1'b0;
    end_drop_missing = 1'b0;
    overflow = 1'b0;
    started = 1'b0;
    closed_zero = 1'b0;
    closed_sat = '0;
    end_stat = '0;

    queue_free = QUEUE_CNT_W'(QUEUE_DEPTH) - queue_count - QUEUE_CNT_W'(push_out);
    beat = s0_valid_r && !i_discard_all;
    start = beat && s0_start_r;
    is_origin = s0_loop_r == '0 && s0_tx_r == '0;
    gap_limit = (gap_r < MIN_GAP) ? MIN_GAP : gap_r;
    timeout = gap_due_r && (mode_cur == MODE_ACQ || (!start && (mode_cur != MODE_IDLE || armed_r)));
    gap_count_nxt = start ? '0 : ((&gap_count_r) ? gap_count_r : gap_count_r + 1'b1);

    // The time-out compare is taken a cycle early, off the frame-start path.
    // The limit can change only with a start, which clears the count. A
    // chirp start in the time-out cycle finds an acquiring frame ended, while
    // discarding and the repeat of a last index still hold it.
    gap_due_nxt = !start && gap_count_nxt + 1'b1 >= gap_limit;
    if (timeout) begin
      armed_nxt = 1'b0;
    end

    // positions in the current frame's geometry
    p_new         = position(s0_loop_r, s0_tx_r, ntx_r);
    frame_last    = frame_size(nl_r, ntx_r) - 1'b1;
    is_last_index = NL_W'(s0_loop_r) == nl_r - 1'b1 && NTX_W'(s0_tx_r) == ntx_r - 1'b1;
    if (NTX_W'(last_tx_r) + 1'b1 >= ntx_r) begin
      next_loop = last_loop_r + 1'b1;
      next_tx   = '0;
    end else begin
      next_loop = last_loop_r;
      next_tx   = last_tx_r + 1'b1;
    end
    p_next = p_last_r + 1'b1;

    // close of the open chirp, for the A part
    for (int r = 0; r < NUM_RX; r++) begin
      closed_sat[r] = clip_r[r] > thresh_r;
    end
    closed_zero = crc_r || long_r || beats_r < ns_r;

    // -------------------------------------------------------------------------
    // Events on the acquiring frame without a chirp start
    // -------------------------------------------------------------------------
    if (mode_cur == MODE_ACQ && (acq_drop || timeout)) begin
      ended = 1'b1;
      rec.items[IT_FE1] = 1'b1;
      if (acq_drop) begin
        rec.end_drop_a = 1'b1;
        mode_nxt = MODE_DISCARD;
      end else begin
        if (open_r) begin
          rec.items[IT_CE1] = 1'b1;
          rec.close_loop    = last_loop_r;
          rec.close_tx      = last_tx_r;
          rec.close_zero    = closed_zero;
          rec.close_sat     = closed_sat;
          crc_count_nxt     = count_add(crc_count_nxt, CNT_W'(crc_r));
          short_long_nxt    = count_add(short_long_nxt, CNT_W'(long_r || beats_r < ns_r));
          sat_rx_nxt        = count_add(sat_rx_nxt, popcount(closed_sat));
        end
        if (p_last_r != frame_last) begin
          rec.items[IT_MS1] = 1'b1;
          rec.miss_loop     = next_loop;
          rec.miss_tx       = next_tx;
          rec.miss_count    = frame_last - p_last_r;
          missing_nxt       = count_add(missing_nxt, CNT_W'(frame_last - p_last_r));
        end
        end_drop_missing = missing_nxt > max_missing_r;
        rec.end_drop_a = end_drop_missing;
        mode_nxt = MODE_IDLE;
      end
      open_nxt = 1'b0;
      end_stat = snapshot(
        tag_cur,
        missing_nxt,
        crc_count_nxt,
        short_long_nxt,
        duplicate_nxt,
        sat_rx_nxt,
        end_drop_missing
      );
    end else if (mode_cur == MODE_DISCARD && timeout) begin
      mode_nxt = MODE_IDLE;
    end

    // -------------------------------------------------------------------------
    // Chirp start
    // -------------------------------------------------------------------------
    dc_change   = i_next_cfg.dc_shift != dc_shift_r;
    next_cfg_ok = cfg_in_range(i_next_cfg.n_samples, i_next_cfg.n_loops, i_next_cfg.n_tx);
    p_start     = position(s0_loop_r, s0_tx_r, i_next_cfg.n_tx);
    can_start   = i_enable && queue_free >= QUEUE_CNT_W'(2);

    if (start) begin
      case (mode_nxt)
        MODE_ACQ: begin
          // close the open chirp first
          if (open_r) begin
            rec.items[IT_CE1] = 1'b1;
            rec.close_loop    = last_loop_r;
            rec.close_tx      = last_tx_r;
            rec.close_zero    = closed_zero;
            rec.close_sat     = closed_sat;
            crc_count_nxt     = count_add(crc_count_nxt, CNT_W'(crc_r));
            short_long_nxt    = count_add(short_long_nxt, CNT_W'(long_r || beats_r < ns_r));
            sat_rx_nxt        = count_add(sat_rx_nxt, popcount(closed_sat));
          end
          open_nxt = 1'b0;

          if (is_origin && p_last_r != '0) begin
            // (0, 0) ends the frame and begins the next
            ended = 1'b1;
            rec.items[IT_FE1] = 1'b1;
            if (p_last_r != frame_last) begin
              rec.items[IT_MS1] = 1'b1;
              rec.miss_loop     = next_loop;
              rec.miss_tx       = next_tx;
              rec.miss_count    = frame_last - p_last_r;
              missing_nxt       = count_add(missing_nxt, CNT_W'(frame_last - p_last_r));
            end
            end_drop_missing = missing_nxt > max_missing_r;
            rec.end_drop_a = end_drop_missing;
            end_stat = snapshot(
              tag_cur,
              missing_nxt,
              crc_count_nxt,
              short_long_nxt,
              duplicate_nxt,
              sat_rx_nxt,
              end_drop_missing
            );
            mode_nxt = MODE_IDLE;
            started = can_start;
          end else if (NL_W'(s0_loop_r) >= nl_r || NTX_W'(s0_tx_r) >= ntx_r
                       || p_new <= p_last_r) begin
            // out of range, repeated or backward
            duplicate_nxt = count_add(duplicate_nxt, CNT_W'(1));
          end else begin
            if (p_new != p_next) begin
              rec.items[IT_MS1] = 1'b1;
              rec.miss_loop     = next_loop;
              rec.miss_tx       = next_tx;
              rec.miss_count    = p_new - p_next;
              missing_nxt       = count_add(missing_nxt, CNT_W'(p_new - p_next));
            end
            rec.items[IT_DT] = 1'b1;
            rec.data_loop    = s0_loop_r;
            rec.data_tx      = s0_tx_r;
            rec.data_index   = '0;
            open_nxt         = 1'b1;
            beats_nxt        = NS_W'(1);
            long_nxt         = 1'b0;
            crc_nxt          = s0_crc_r;
            for (int r = 0; r < NUM_RX; r++) clip_nxt[r] = CNT_W'(s0_clip_r[r]);
            p_last_nxt    = p_new;
            last_loop_nxt = s0_loop_r;
            last_tx_nxt   = s0_tx_r;
          end
        end

        MODE_DISCARD: begin
          if (is_origin) begin
            mode_nxt = MODE_IDLE;
            started  = can_start;
          end else if (is_last_index) begin
            mode_nxt = MODE_IDLE;
          end
        end

        default: begin
          if (armed_r && is_last_index) begin
            // repeat of the last index of a frame that ended there, counted while enabled
            pending_dup_nxt = count_add(pending_dup_nxt, CNT_W'(i_enable));
          end else begin
            armed_nxt = 1'b0;
            if (next_cfg_ok && (NL_W'(s0_loop_r) >= i_next_cfg.n_loops
                                || NTX_W'(s0_tx_r) >= i_next_cfg.n_tx)) begin
              if (i_enable) begin
                pending_dup_nxt = count_add(pending_dup_nxt, CNT_W'(1));
              end
            end else begin
              started = can_start;
            end
          end
        end
      endcase

      // -----------------------------------------------------------------------
      // Frame start with the next configuration
      // -----------------------------------------------------------------------
      // The B part is written as if ctl takes the frame. A refusal next
      // cycle turns the mode to DISCARD and drops the B items. A DC clear
      // dropped with them stays owed to the next frame that ctl takes.
      if (started) begin
        armed_nxt         = 1'b0;
        ns_nxt            = i_next_cfg.n_samples;
        nl_nxt            = i_next_cfg.n_loops;
        ntx_nxt           = i_next_cfg.n_tx;
        gap_nxt           = i_next_cfg.chirp_gap;
        max_missing_nxt   = i_next_cfg.max_missing;
        dc_shift_nxt      = i_next_cfg.dc_shift;
        dc_clear_nxt      = dc_clear_cur || dc_change;
        thresh_nxt        = i_next_cfg.sat_thresh;
        mode_nxt          = MODE_ACQ;
        missing_nxt       = CNT_W'(p_start);
        crc_count_nxt     = '0;
        short_long_nxt    = '0;
        sat_rx_nxt        = '0;
        rec.dc_clear      = dc_clear_cur || dc_change;
        rec.dc_shift      = i_next_cfg.dc_shift;
        rec.items[IT_MS2] = p_start != '0;
        rec.lead_count    = p_start;
        rec.items[IT_DT]  = 1'b1;
        rec.data_loop     = s0_loop_r;
        rec.data_tx       = s0_tx_r;
        rec.data_index    = '0;
        open_nxt          = 1'b1;
        beats_nxt         = NS_W'(1);
        long_nxt          = 1'b0;
        crc_nxt           = s0_crc_r;
        for (int r = 0; r < NUM_RX; r++) clip_nxt[r] = CNT_W'(s0_clip_r[r]);
        p_last_nxt    = p_start;
        last_loop_nxt = s0_loop_r;
        last_tx_nxt   = s0_tx_r;
      end

      // -----------------------------------------------------------------------
      // Beat inside an open chirp
      // -----------------------------------------------------------------------
    end else if (beat && mode_nxt == MODE_ACQ && open_r) begin
      crc_nxt = crc_r || s0_crc_r;
      if (beats_r < ns_r) begin
        rec.items[IT_DT] = 1'b1;
        beats_nxt = beats_r + 1'b1;
        for (int r = 0; r < NUM_RX; r++) begin
          clip_nxt[r] = count_add(clip_r[r], CNT_W'(s0_clip_r[r]));
        end

        // the frame's last position closes at its N_s-th beat
        if (beats_nxt == ns_r && p_last_r == frame_last) begin
          rec.items[IT_CE2] = 1'b1;
          rec.items[IT_FE2] = 1'b1;
          rec.last_zero     = crc_nxt;
          for (int r = 0; r < NUM_RX; r++) begin
            rec.last_sat[r] = clip_nxt[r] > thresh_r;
          end
          crc_count_nxt = count_add(crc_count_nxt, CNT_W'(crc_nxt));
          sat_rx_nxt = count_add(sat_rx_nxt, popcount(rec.last_sat));
          end_drop_missing = missing_nxt > max_missing_r;
          rec.end_drop_b = end_drop_missing;
          end_stat = snapshot(
            tag_cur,
            missing_nxt,
            crc_count_nxt,
            short_long_nxt,
            duplicate_nxt,
            sat_rx_nxt,
            end_drop_missing
          );
          ended = 1'b1;
          open_nxt = 1'b0;
          armed_nxt = 1'b1;
          mode_nxt = MODE_IDLE;
        end
      end else begin
        long_nxt = 1'b1;
      end
    end

    // -------------------------------------------------------------------------
    // Overflow: a record that keeps the frame acquiring finds no room
    // -------------------------------------------------------------------------
    push = |rec.items;
    if (push && mode_nxt == MODE_ACQ && !started && queue_free < QUEUE_CNT_W'(2)) begin
      overflow = 1'b1;
      ended = 1'b1;
      end_drop_missing = 1'b0;
      rec.items = '0;
      rec.items[IT_FE1] = 1'b1;
      rec.end_drop_a = 1'b1;
      open_nxt = 1'b0;
      mode_nxt = MODE_DISCARD;
      end_stat = snapshot(tag_cur, missing_nxt, crc_count_nxt, short_long_nxt, duplicate_nxt,
                          sat_rx_nxt, 1'b0);
    end

    if (i_soft_reset) begin
      push = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_reset) begin
      mode_r        <= MODE_IDLE;
      tag_r         <= '0;
      ns_r          <= NS_W'(MAX_NS);
      nl_r          <= NL_W'(MAX_NL);
      ntx_r         <= NTX_W'(1);
      gap_r         <= MIN_GAP;
      max_missing_r <= '0;
      dc_shift_r    <= '0;
      dc_clear_r    <= 1'b0;
      thresh_r      <= '0;
      p_last_r      <= '0;
      last_loop_r   <= '0;
      last_tx_r     <= '0;
      open_r        <= 1'b0;
      beats_r       <= '0;
      long_r        <= 1'b0;
      crc_r         <= 1'b0;
      clip_r        <= '0;
      missing_r     <= '0;
      crc_count_r   <= '0;
      short_long_r  <= '0;
      duplicate_r   <= '0;
      sat_rx_r      <= '0;
      pending_dup_r <= '0;
      gap_count_r   <= '0;
      gap_due_r     <= 1'b0;
      armed_r       <= 1'b0;
      start_r       <= 1'b0;
      push_r        <= 1'b0;
    end else begin
      mode_r        <= mode_nxt;
      tag_r         <= tag_nxt;
      ns_r          <= ns_nxt;
      nl_r          <= nl_nxt;
      ntx_r         <= ntx_nxt;
      gap_r         <= gap_nxt;
      max_missing_r <= max_missing_nxt;
      dc_shift_r    <= dc_shift_nxt;
      dc_clear_r    <= dc_clear_nxt;
      thresh_r      <= thresh_nxt;
      p_last_r      <= p_last_nxt;
      last_loop_r   <= last_loop_nxt;
      last_tx_r     <= last_tx_nxt;
      open_r        <= open_nxt;
      beats_r       <= beats_nxt;
      long_r        <= long_nxt;
      crc_r         <= crc_nxt;
      clip_r        <= clip_nxt;
      missing_r     <= missing_nxt;
      crc_count_r   <= crc_count_nxt;
      short_long_r  <= short_long_nxt;
      duplicate_r   <= duplicate_nxt;
      sat_rx_r      <= sat_rx_nxt;
      pending_dup_r <= pending_dup_nxt;
      gap_count_r   <= gap_count_nxt;
      gap_due_r     <= gap_due_nxt;
      armed_r       <= armed_nxt;
      start_r       <= started;
      push_r        <= push;
    end
  end

  always_ff @(posedge i_clk) begin
    rec_r <= rec;
  end

  assign o_frame_start = start_r;

  // ===========================================================================
  // Frame reports
  // ===========================================================================
  logic                  end_valid_r;
  acq_stat_t             end_stat_r;
  logic                  overflow_r;
  logic      [TAG_W-1:0] overflow_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_reset) begin
      end_valid_r <= 1'b0;
      overflow_r  <= 1'b0;
    end else begin
      end_valid_r <= ended;
      overflow_r  <= overflow;
    end
  end

  // The end is decided a cycle after the beat or time-out that causes it
  logic [TIME_W-1:0] time_prev_r;

  always_ff @(posedge i_clk) begin
    time_prev_r       <= i_time_ns;
    end_stat_r        <= end_stat;
    end_stat_r.t_last <= time_prev_r;
    overflow_tag_r    <= tag_cur;
  end

  assign o_frame_end_valid = end_valid_r;
  assign o_frame_end_stat  = end_stat_r;
  assign o_overflow_valid  = overflow_r;
  assign o_overflow_tag    = overflow_tag_r;
  assign o_acquiring       = mode_r == MODE_ACQ && !start_r;

  // ===========================================================================
  // Event queue, expander and DC removal
  // ===========================================================================
  tdbs_ingest_expand u_expand (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_soft_reset (i_soft_reset),
      .i_push       (push_out),
      .i_record     (rec_out),
      .o_queue_ready(queue_ready),
      .o_queue_count(queue_count),
      .o_beat_valid (o_beat_valid),
      .i_beat_ready (i_beat_ready),
      .o_beat       (o_beat)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // the reserve entry means a record always finds room
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset) push_out |-> queue_ready);

  a_acquiring_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
                   mode_cur == MODE_ACQ |-> queue_free >= QUEUE_CNT_W'(1));

  a_start_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
                   o_frame_start |-> !$isunknown(
      i_start_ok
  ));

  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset) overflow |-> ended);

  // a kept frame never stores a beat while a DC clear is owed
  a_dc_clear_delivered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
                   mode_cur == MODE_ACQ |-> !dc_clear_cur);

  a_tready_in_soft_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_soft_reset |=> !o_axis_tready);
`endif

endmodule
