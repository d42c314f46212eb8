// =============================================================================
// tdbs_ingest.sv : tuser decode, sequence check, DC removal
// =============================================================================

// Every arriving beat is decided in one cycle and leaves one event record
// that lists, in stream order, the items it produces (chirp closes, MISSING
// runs, frame ends, the DATA beat). An expander sends the items one a cycle.
// A MISSING item carries a run length in its index, so a gap of any size
// costs one item. A record that keeps a frame acquiring needs two free
// entries, which always leaves room for the FRAME_END of an overflow drop.
module tdbs_ingest
  import tdbs_pkg::*;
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

  localparam int unsigned CNT_W = 10;
  localparam int unsigned GAP_W = 24;
  localparam int unsigned POS_W = 10;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned ACC_W = 32;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [GAP_W-1:0] MIN_GAP = GAP_W'(16);
  localparam logic [CNT_W-1:0] CNT_MAX = '1;
  localparam logic signed [SAMPLE_W-1:0] CLIP_HIGH = 16'sh7FFF;
  localparam logic signed [SAMPLE_W-1:0] CLIP_LOW = 16'sh8000;

  // record items in stream order
  localparam int unsigned NUM_ITEMS = 7;
  localparam int unsigned IT_CE1 = 0;
  localparam int unsigned IT_MS1 = 1;
  localparam int unsigned IT_FE1 = 2;
  localparam int unsigned IT_MS2 = 3;
  localparam int unsigned IT_DT = 4;
  localparam int unsigned IT_CE2 = 5;
  localparam int unsigned IT_FE2 = 6;

  typedef enum logic [1:0] {
    MODE_IDLE,
    MODE_ACQ,
    MODE_DISCARD
  } mode_e;

  // A part: the frame that was acquiring. B part: the frame acquiring after.
  typedef struct packed {
    logic [NUM_ITEMS-1:0]          items;
    logic [TAG_W-1:0]              tag_a;
    logic [LOOP_W-1:0]             close_loop;
    logic [TX_W-1:0]               close_tx;
    logic                          close_zero;
    logic [NUM_RX-1:0]             close_sat;
    logic [LOOP_W-1:0]             miss_loop;
    logic [TX_W-1:0]               miss_tx;
    logic [POS_W-1:0]              miss_count;
    logic                          end_drop_a;
    logic [TAG_W-1:0]              tag_b;
    logic [POS_W-1:0]              lead_count;
    logic                          new_frame;
    logic [SHIFT_W-1:0]            dc_shift;
    logic [LOOP_W-1:0]             data_loop;
    logic [TX_W-1:0]               data_tx;
    logic [NS_W-1:0]               data_index;
    logic [NUM_RX-1:0][CPLX_W-1:0] data;
    logic                          last_zero;
    logic [NUM_RX-1:0]             last_sat;
    logic                          end_drop_b;
  } record_t;

  localparam int unsigned RECORD_W = $bits(record_t);

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic [CNT_W-1:0] count_add(input logic [CNT_W-1:0] count,
                                                 input logic [CNT_W-1:0] add);
    logic [CNT_W:0] sum;
    sum = {1'b0, count} + {1'b0, add};
    return sum[CNT_W] ? CNT_MAX : sum[CNT_W-1:0];
  endfunction

  // l * N_tx + t with N_tx of 1 to 3
  function automatic logic [POS_W-1:0] position(
      input logic [LOOP_W-1:0] loop, input logic [TX_W-1:0] tx, input logic [NTX_W-1:0] n_tx);
    logic [POS_W-1:0] result;
    result = POS_W'(tx);
    if (n_tx[0]) result = result + POS_W'(loop);
    if (n_tx[1]) result = result + (POS_W'(loop) << 1);
    return result;
  endfunction

  function automatic logic [POS_W-1:0] frame_size(input logic [NL_W-1:0] n_loops,
                                                  input logic [NTX_W-1:0] n_tx);
    logic [POS_W-1:0] result;
    result = '0;
    if (n_tx[0]) result = result + POS_W'(n_loops);
    if (n_tx[1]) result = result + (POS_W'(n_loops) << 1);
    return result;
  endfunction

  function automatic logic cfg_in_range(input logic [NS_W-1:0] n_samples,
                                        input logic [NL_W-1:0] n_loops,
                                        input logic [NTX_W-1:0] n_tx);
    return n_samples >= NS_W'(MIN_NS) && n_samples <= NS_W'(MAX_NS)
        && n_loops >= NL_W'(MIN_NL) && n_loops <= NL_W'(MAX_NL) && n_tx != '0;
  endfunction

  function automatic acq_stat_t snapshot(
      input logic [TAG_W-1:0] tag, input logic [CNT_W-1:0] missing, input logic [CNT_W-1:0] crc,
      input logic [CNT_W-1:0] short_long, input logic [CNT_W-1:0] duplicate,
      input logic [CNT_W-1:0] sat_rx, input logic drop_missing);
    acq_stat_t stat;
    stat.tag          = tag;
    stat.t_last       = '0;
    stat.missing      = missing;
    stat.crc          = crc;
    stat.short_long   = short_long;
    stat.duplicate    = duplicate;
    stat.sat_rx       = sat_rx;
    stat.drop_missing = drop_missing;
    return stat;
  endfunction

  function automatic logic [CNT_W-1:0] popcount(input logic [NUM_RX-1:0] bits);
    logic [CNT_W-1:0] result;
    result = '0;
    for (int r = 0; r < NUM_RX; r++) result = result + CNT_W'(bits[r]);
    return result;
  endfunction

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

  logic                          unused_next_cfg;

  assign o_axis_tready   = i_rst_n && !i_soft_reset;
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

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_reset) begin
      s0_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= i_axis_tvalid;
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
  mode_e                                  mode_r;
  mode_e                                  mode_nxt;
  logic      [      TAG_W-1:0]            tag_r;
  logic      [      TAG_W-1:0]            tag_nxt;
  logic      [       NS_W-1:0]            ns_r;
  logic      [       NS_W-1:0]            ns_nxt;
  logic      [       NL_W-1:0]            nl_r;
  logic      [       NL_W-1:0]            nl_nxt;
  logic      [      NTX_W-1:0]            ntx_r;
  logic      [      NTX_W-1:0]            ntx_nxt;
  logic      [      GAP_W-1:0]            gap_r;
  logic      [      GAP_W-1:0]            gap_nxt;
  logic      [      CNT_W-1:0]            max_missing_r;
  logic      [      CNT_W-1:0]            max_missing_nxt;
  logic      [    SHIFT_W-1:0]            dc_shift_r;
  logic      [    SHIFT_W-1:0]            dc_shift_nxt;
  logic      [      CNT_W-1:0]            thresh_r;
  logic      [      CNT_W-1:0]            thresh_nxt;

  logic      [      POS_W-1:0]            p_last_r;
  logic      [      POS_W-1:0]            p_last_nxt;
  logic      [     LOOP_W-1:0]            last_loop_r;
  logic      [     LOOP_W-1:0]            last_loop_nxt;
  logic      [       TX_W-1:0]            last_tx_r;
  logic      [       TX_W-1:0]            last_tx_nxt;

  logic                                   open_r;
  logic                                   open_nxt;
  logic      [       NS_W-1:0]            beats_r;
  logic      [       NS_W-1:0]            beats_nxt;
  logic                                   long_r;
  logic                                   long_nxt;
  logic                                   crc_r;
  logic                                   crc_nxt;
  logic      [     NUM_RX-1:0][CNT_W-1:0] clip_r;
  logic      [     NUM_RX-1:0][CNT_W-1:0] clip_nxt;

  logic      [      CNT_W-1:0]            missing_r;
  logic      [      CNT_W-1:0]            missing_nxt;
  logic      [      CNT_W-1:0]            crc_count_r;
  logic      [      CNT_W-1:0]            crc_count_nxt;
  logic      [      CNT_W-1:0]            short_long_r;
  logic      [      CNT_W-1:0]            short_long_nxt;
  logic      [      CNT_W-1:0]            duplicate_r;
  logic      [      CNT_W-1:0]            duplicate_nxt;
  logic      [      CNT_W-1:0]            sat_rx_r;
  logic      [      CNT_W-1:0]            sat_rx_nxt;
  logic      [      CNT_W-1:0]            pending_dup_r;
  logic      [      CNT_W-1:0]            pending_dup_nxt;

  logic      [      GAP_W-1:0]            gap_count_r;
  logic      [      GAP_W-1:0]            gap_count_nxt;
  logic                                   armed_r;
  logic                                   armed_nxt;

  // ===========================================================================
  // Decision
  // ===========================================================================
  record_t                                rec;
  logic                                   push;
  logic      [QUEUE_CNT_W-1:0]            queue_count;
  logic      [QUEUE_CNT_W-1:0]            queue_free;
  logic                                   queue_ready;

  logic                                   beat;
  logic                                   start;
  logic                                   is_origin;
  logic      [      GAP_W-1:0]            gap_limit;
  logic                                   timeout;
  logic                                   gap_due_r;
  logic                                   gap_due_nxt;
  logic      [      POS_W-1:0]            p_new;
  logic      [      POS_W-1:0]            p_next;
  logic      [      POS_W-1:0]            frame_last;
  logic      [     LOOP_W-1:0]            next_loop;
  logic      [       TX_W-1:0]            next_tx;
  logic                                   is_last_index;
  logic                                   next_cfg_ok;
  logic      [      POS_W-1:0]            p_start;
  logic                                   can_start;
  logic                                   closed_zero;
  logic      [     NUM_RX-1:0]            closed_sat;
  logic                                   ended;
  logic                                   end_drop_missing;
  logic                                   overflow;
  logic                                   started;
  acq_stat_t                              end_stat;

  always_comb begin
    mode_nxt = mode_r;
    tag_nxt = tag_r;
    ns_nxt = ns_r;
    nl_nxt = nl_r;
    ntx_nxt = ntx_r;
    gap_nxt = gap_r;
    max_missing_nxt = max_missing_r;
    dc_shift_nxt = dc_shift_r;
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
    duplicate_nxt = duplicate_r;
    sat_rx_nxt = sat_rx_r;
    pending_dup_nxt = pending_dup_r;
    armed_nxt = armed_r;

    rec = '0;
    rec.tag_a = tag_r;
    rec.tag_b = tag_r;
    rec.dc_shift = dc_shift_r;
    rec.data = s0_data_r;
    rec.data_loop = last_loop_r;
    rec.data_tx = last_tx_r;
    rec.data_index = beats_r;
    ended = 1'b0;
    end_drop_missing = 1'b0;
    overflow = 1'b0;
    started = 1'b0;
    o_frame_start = 1'b0;
    closed_zero = 1'b0;
    closed_sat = '0;
    end_stat = '0;

    queue_free = QUEUE_CNT_W'(QUEUE_DEPTH) - queue_count;
    beat = s0_valid_r && !i_discard_all;
    start = beat && s0_start_r;
    is_origin = s0_loop_r == '0 && s0_tx_r == '0;
    gap_limit = (gap_r < MIN_GAP) ? MIN_GAP : gap_r;
    timeout = !start && gap_due_r && (mode_r != MODE_IDLE || armed_r);
    gap_count_nxt = start ? '0 : ((&gap_count_r) ? gap_count_r : gap_count_r + 1'b1);

    // The time-out compare is taken a cycle early, off the frame-start path.
    // The limit can change only with a start, which clears the count.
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
    if (mode_r == MODE_ACQ && (i_acq_drop || timeout)) begin
      ended = 1'b1;
      rec.items[IT_FE1] = 1'b1;
      if (i_acq_drop) begin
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
        tag_r,
        missing_nxt,
        crc_count_nxt,
        short_long_nxt,
        duplicate_nxt,
        sat_rx_nxt,
        end_drop_missing
      );
    end else if (mode_r == MODE_DISCARD && timeout) begin
      mode_nxt = MODE_IDLE;
    end

    // -------------------------------------------------------------------------
    // Chirp start
    // -------------------------------------------------------------------------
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
              tag_r,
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
            // repeat of the last index of a frame that ended there
            pending_dup_nxt = count_add(pending_dup_nxt, CNT_W'(1));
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
      if (started) begin
        o_frame_start   = 1'b1;
        armed_nxt       = 1'b0;
        ns_nxt          = i_next_cfg.n_samples;
        nl_nxt          = i_next_cfg.n_loops;
        ntx_nxt         = i_next_cfg.n_tx;
        gap_nxt         = i_next_cfg.chirp_gap;
        max_missing_nxt = i_next_cfg.max_missing;
        dc_shift_nxt    = i_next_cfg.dc_shift;
        thresh_nxt      = i_next_cfg.sat_thresh;
        if (i_start_ok) begin
          mode_nxt        = MODE_ACQ;
          tag_nxt         = i_start_tag;
          missing_nxt     = CNT_W'(p_start);
          crc_count_nxt   = '0;
          short_long_nxt  = '0;
          sat_rx_nxt      = '0;
          duplicate_nxt   = pending_dup_nxt;
          pending_dup_nxt = '0;
          rec.tag_b       = i_start_tag;
          rec.new_frame   = 1'b1;
          rec.dc_shift    = i_next_cfg.dc_shift;
          if (p_start != '0) begin
            rec.items[IT_MS2] = 1'b1;
            rec.lead_count    = p_start;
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
          p_last_nxt    = p_start;
          last_loop_nxt = s0_loop_r;
          last_tx_nxt   = s0_tx_r;
        end else begin
          mode_nxt = MODE_DISCARD;
        end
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
            tag_r,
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
      end_stat = snapshot(tag_r, missing_nxt, crc_count_nxt, short_long_nxt, duplicate_nxt,
                          sat_rx_nxt, 1'b0);
    end

    if (i_soft_reset) begin
      push          = 1'b0;
      o_frame_start = 1'b0;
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
    end else begin
      mode_r        <= mode_nxt;
      tag_r         <= tag_nxt;
      ns_r          <= ns_nxt;
      nl_r          <= nl_nxt;
      ntx_r         <= ntx_nxt;
      gap_r         <= gap_nxt;
      max_missing_r <= max_missing_nxt;
      dc_shift_r    <= dc_shift_nxt;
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
    end
  end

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
    overflow_tag_r    <= tag_r;
  end

  assign o_frame_end_valid = end_valid_r;
  assign o_frame_end_stat  = end_stat_r;
  assign o_overflow_valid  = overflow_r;
  assign o_overflow_tag    = overflow_tag_r;
  assign o_acquiring       = mode_r == MODE_ACQ;

  // ===========================================================================
  // Event queue
  // ===========================================================================
  logic                   head_valid;
  logic                   head_pop;
  logic    [RECORD_W-1:0] head_rdata;
  record_t                head;

  tdbs_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_events (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n && !i_soft_reset),
      .i_valid(push),
      .o_ready(queue_ready),
      .i_data (rec),
      .o_valid(head_valid),
      .i_ready(head_pop),
      .o_data (head_rdata),
      .o_count(queue_count)
  );

  assign head = record_t'(head_rdata);

  // ===========================================================================
  // Expander and DC removal
  // ===========================================================================
  logic      [NUM_ITEMS-1:0]                    sent_r;
  logic      [NUM_ITEMS-1:0]                    sent_nxt;
  logic      [NUM_ITEMS-1:0]                    remaining;
  logic      [NUM_ITEMS-1:0]                    pick;
  logic                                         load;
  logic                                         emit;
  logic                                         out_valid_r;
  ing_beat_t                                    out_r;
  ing_beat_t                                    item;
  logic      [   NUM_RX-1:0][1:0][   ACC_W-1:0] acc_r;
  logic      [   NUM_RX-1:0][1:0][   ACC_W-1:0] acc_nxt;
  logic      [   NUM_RX-1:0][1:0][SAMPLE_W-1:0] dc_out;

  always_comb begin
    remaining = head.items & ~sent_r;
    pick      = remaining & (~remaining + 1'b1);
    load      = !out_valid_r || i_beat_ready;
    emit      = head_valid && load;
    head_pop  = emit && (remaining & ~pick) == '0;
    sent_nxt  = sent_r;
    if (emit) begin
      sent_nxt = head_pop ? '0 : (sent_r | pick);
    end

    // est = acc >>> K, y = sat_16(x - est), acc += x - est
    acc_nxt = acc_r;
    for (int r = 0; r < NUM_RX; r++) begin
      for (int part = 0; part < 2; part++) begin
        logic signed [ACC_W-1:0] acc;
        logic signed [ACC_W-1:0] est;
        logic signed [SAMPLE_W-1:0] x;
        logic signed [ACC_W:0] diff;
        x    = head.data[r][part*SAMPLE_W+:SAMPLE_W];
        acc  = head.new_frame ? '0 : acc_r[r][part];
        est  = acc >>> head.dc_shift;
        diff = (ACC_W + 1)'(x) - (ACC_W + 1)'(est);
        if (head.dc_shift == '0) begin
          dc_out[r][part] = x;
        end else if (diff > (ACC_W + 1)'(32767)) begin
          dc_out[r][part] = 16'sh7FFF;
        end else if (diff < -(ACC_W + 1)'(32768)) begin
          dc_out[r][part] = 16'sh8000;
        end else begin
          dc_out[r][part] = diff[SAMPLE_W-1:0];
        end
        if (emit && pick[IT_DT]) begin
          acc_nxt[r][part] = acc + ACC_W'(x) - est;
        end
      end
    end

    item = '0;
    unique case (1'b1)
      pick[IT_CE1]: begin
        item.kind   = TOK_CHIRP_END;
        item.tag    = head.tag_a;
        item.loop   = head.close_loop;
        item.tx     = head.close_tx;
        item.zero   = head.close_zero;
        item.rx_sat = head.close_sat;
      end
      pick[IT_MS1]: begin
        item.kind  = TOK_MISSING;
        item.tag   = head.tag_a;
        item.loop  = head.miss_loop;
        item.tx    = head.miss_tx;
        item.index = NS_W'(head.miss_count);
      end
      pick[IT_FE1]: begin
        item.kind = TOK_FRAME_END;
        item.tag  = head.tag_a;
        item.drop = head.end_drop_a;
      end
      pick[IT_MS2]: begin
        item.kind  = TOK_MISSING;
        item.tag   = head.tag_b;
        item.index = NS_W'(head.lead_count);
      end
      pick[IT_DT]: begin
        item.kind  = TOK_DATA;
        item.tag   = head.tag_b;
        item.loop  = head.data_loop;
        item.tx    = head.data_tx;
        item.index = head.data_index;
        for (int r = 0; r < NUM_RX; r++) begin
          item.data[r] = {dc_out[r][1], dc_out[r][0]};
        end
      end
      pick[IT_CE2]: begin
        item.kind   = TOK_CHIRP_END;
        item.tag    = head.tag_b;
        item.loop   = head.data_loop;
        item.tx     = head.data_tx;
        item.zero   = head.last_zero;
        item.rx_sat = head.last_sat;
      end
      pick[IT_FE2]: begin
        item.kind = TOK_FRAME_END;
        item.tag  = head.tag_b;
        item.drop = head.end_drop_b;
      end
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_reset) begin
      sent_r      <= '0;
      out_valid_r <= 1'b0;
    end else begin
      sent_r <= sent_nxt;
      if (load) begin
        out_valid_r <= emit;
      end
    end
  end

  // The DC accumulators restart from zero on the first beat of every frame
  always_ff @(posedge i_clk) begin
    acc_r <= acc_nxt;
    if (emit) begin
      out_r <= item;
    end
  end

  assign o_beat_valid = out_valid_r;
  assign o_beat       = out_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
                   o_beat_valid && !i_beat_ready |=> o_beat_valid && $stable(
      o_beat
  ));

  // the reserve entry means a record always finds room
  a_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset) push |-> queue_ready);

  a_acquiring_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
                   mode_r == MODE_ACQ |-> queue_free >= QUEUE_CNT_W'(1));

  a_no_empty_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
                   head_valid |-> head.items != '0);

  a_start_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset)
                   o_frame_start |-> !$isunknown(
      i_start_ok
  ));

  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_soft_reset) overflow |-> ended);

  a_tready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axis_tready);
`endif

endmodule
