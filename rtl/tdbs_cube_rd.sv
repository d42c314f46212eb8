// =============================================================================
// tdbs_cube_rd.sv : cube reader, column requests and lane output
// =============================================================================

module tdbs_cube_rd
  import tdbs_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  ctx_t     [          NUM_CTX-1:0] i_ctx,
    input  logic                             i_soft_reset,
    input  logic                             i_p1_start_valid,
    input  logic     [            TAG_W-1:0] i_p1_start_tag,
    input  logic                             i_p1_flush,
    output logic                             o_rd_ar_valid,
    input  logic                             i_rd_ar_ready,
    output dma_ar_t                          o_rd_ar,
    input  logic                             i_rd_r_valid,
    input  dma_r_t                           i_rd_r,
    output logic                             o_col_valid,
    input  logic                             i_col_ready,
    output col_smp_t                         o_col,
    output logic                             o_rd_done_valid,
    output logic     [            TAG_W-1:0] o_rd_done_tag,
    output logic                             o_rd_done_err,
    output logic                             o_rd_idle,
    output logic                             o_map_buf,
    output logic     [$clog2(MAX_PAIRS)-1:0] o_map_pair,
    input  logic     [           MAX_TX-1:0] i_map_written
);

  localparam int unsigned SLOTS = MAX_OUTSTANDING;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned CNT_W = $clog2(BURST_BEATS + 1);
  localparam int unsigned PAIR_W = $clog2(MAX_PAIRS);
  localparam int unsigned TILE_W = 12;
  localparam int unsigned ORDER_DEPTH = 16;
  localparam int unsigned PF_DEPTH = 4;
  localparam int unsigned PF_CNT_W = $clog2(PF_DEPTH + 1);

  // One pair group: the bursts of TX 0 to N_tx - 1 of one loop pair
  typedef struct packed {
    logic [MAX_TX-1:0]             written;
    logic [MAX_TX-1:0][SLOT_W-1:0] slot;
  } group_t;

  typedef struct packed {
    logic [COL_W-1:0]  col;
    logic [LOOP_W-1:0] loop;
    logic [1:0]        rsub;
    logic [TX_W-1:0]   tx;
    logic              first;
    logic              last;
  } meta_t;

  typedef struct packed {
    meta_t                 meta;
    logic [AXI_DATA_W-1:0] lane0;
    logic [AXI_DATA_W-1:0] lane1;
  } pair_t;

  logic stop;
  assign stop = i_p1_flush || i_soft_reset;

  // ===========================================================================
  // Frame parameters
  // ===========================================================================
  logic [     TAG_W-1:0] tag_r;
  logic                  buf_r;
  logic [AXI_ADDR_W-1:0] base_r;
  logic [      NL_W-1:0] loops_r;
  logic [     NTX_W-1:0] ntx_r;
  logic [      TX_W-1:0] tx_last_r;
  logic [    PAIR_W-1:0] pair_last_r;
  logic [    LOOP_W-1:0] loop_last_r;
  logic [     COL_W-1:0] col_last_r;

  logic [      NL_W-1:0] start_loops;
  logic [   LOG2N_W-1:0] start_log2_nr;
  logic [   LOG2N_W-1:0] start_log2_nd;

  always_comb begin
    start_loops   = i_ctx[i_p1_start_tag].cfg.n_loops;
    start_log2_nr = i_ctx[i_p1_start_tag].log2_nr;
    start_log2_nd = i_ctx[i_p1_start_tag].log2_nd;
  end

  always_ff @(posedge i_clk) begin
    if (i_p1_start_valid) begin
      tag_r <= i_p1_start_tag;
      buf_r <= i_ctx[i_p1_start_tag].cube_buf;
      base_r      <= i_ctx[i_p1_start_tag].cube_buf ? i_ctx[i_p1_start_tag].cfg.cube_base1 :
          i_ctx[i_p1_start_tag].cfg.cube_base0;
      loops_r <= start_loops;
      ntx_r <= i_ctx[i_p1_start_tag].cfg.n_tx;
      tx_last_r <= TX_W'(i_ctx[i_p1_start_tag].cfg.n_tx - 1'b1);
      pair_last_r <= PAIR_W'((start_loops - 1'b1) >> 1);
      loop_last_r <= LOOP_W'((MAX_ND - 1) >> (LOG2N_W'(DFFT_STAGES) - start_log2_nd));
      col_last_r <= COL_W'((MAX_NR >> 3) - 1) >> (LOG2N_W'(RFFT_STAGES) - start_log2_nr);
    end
  end

  // ===========================================================================
  // Reorder buffer
  // ===========================================================================
  logic                             rob_alloc;
  logic                             rob_alloc_ok;
  logic [    SLOT_W-1:0]            rob_alloc_slot;
  logic [     SLOTS-1:0]            rob_release;
  logic                             rob_rd_en;
  logic [    SLOT_W-1:0]            rob_rd_slot;
  logic [BEAT_LEN_W-1:0]            rob_rd_beat;
  logic [AXI_DATA_W-1:0]            rob_rd_data;
  logic [     SLOTS-1:0][CNT_W-1:0] rob_arrived;
  logic                             rob_pending;
  logic                             rob_busy;

  tdbs_cube_rob #(
      .SLOTS(SLOTS)
  ) u_rob (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_alloc      (rob_alloc),
      .o_alloc_ok   (rob_alloc_ok),
      .o_alloc_slot (rob_alloc_slot),
      .i_r_valid    (i_rd_r_valid),
      .i_r          (i_rd_r),
      .i_release    (rob_release),
      .i_release_all(stop),
      .i_rd_en      (rob_rd_en),
      .i_rd_slot    (rob_rd_slot),
      .i_rd_beat    (rob_rd_beat),
      .o_rd_data    (rob_rd_data),
      .o_arrived    (rob_arrived),
      .o_pending    (rob_pending),
      .o_busy       (rob_busy)
  );

  // ===========================================================================
  // Requests
  // ===========================================================================
  logic                                req_active_r;
  logic                                req_active_nxt;
  logic    [                COL_W-1:0] rq_col_r;
  logic    [                COL_W-1:0] rq_col_nxt;
  logic    [               PAIR_W-1:0] rq_pair_r;
  logic    [               PAIR_W-1:0] rq_pair_nxt;
  logic    [                 TX_W-1:0] rq_tx_r;
  logic    [                 TX_W-1:0] rq_tx_nxt;
  logic    [               TILE_W-1:0] tile_r;
  logic    [               TILE_W-1:0] tile_nxt;
  group_t                              acc_r;
  group_t                              acc_nxt;
  logic                                ar_valid_r;
  logic                                ar_valid_nxt;
  dma_ar_t                             ar_r;
  dma_ar_t                             ar_nxt;

  logic                                rq_written;
  logic                                rq_tx_end;
  logic                                rq_step;
  logic    [               TILE_W-1:0] rq_tile;

  // order queue
  logic                                order_push;
  logic                                order_in_ready;
  group_t                              order_in;
  logic                                order_valid;
  logic                                order_pop;
  group_t                              order_out;
  logic    [$clog2(ORDER_DEPTH+1)-1:0] order_count;

  assign o_map_buf  = buf_r;
  assign o_map_pair = rq_pair_r;

  always_comb begin
    req_active_nxt = req_active_r;
    rq_col_nxt = rq_col_r;
    rq_pair_nxt = rq_pair_r;
    rq_tx_nxt = rq_tx_r;
    tile_nxt = tile_r;
    acc_nxt = acc_r;
    ar_valid_nxt = ar_valid_r && !i_rd_ar_ready;
    ar_nxt = ar_r;

    rq_written = i_map_written[rq_tx_r];
    rq_tx_end = rq_tx_r == tx_last_r;
    rq_tile = tile_r + TILE_W'(rq_tx_r);
    rq_step        = req_active_r && !stop && (!ar_valid_r || i_rd_ar_ready) &&
        (!rq_tx_end || order_in_ready) && (!rq_written || rob_alloc_ok);
    rob_alloc = rq_step && rq_written;

    order_in = acc_r;
    order_in.written[rq_tx_r] = rq_written;
    order_in.slot[rq_tx_r] = rob_alloc_slot;
    order_push = rq_step && rq_tx_end;

    if (rq_step) begin
      acc_nxt = order_in;
      if (rq_written) begin
        ar_valid_nxt = 1'b1;
        ar_nxt.addr  = base_r + AXI_ADDR_W'({rq_tile, rq_pair_r[2:0], 8'h00});
        ar_nxt.len   = BEAT_LEN_W'(BURST_BEATS - 1);
        ar_nxt.slot  = $bits(ar_nxt.slot)'(rob_alloc_slot);
      end

      // next burst in TX, pair, column order
      if (!rq_tx_end) begin
        rq_tx_nxt = rq_tx_r + 1'b1;
      end else begin
        rq_tx_nxt = '0;
        acc_nxt   = '0;
        if (rq_pair_r == pair_last_r) begin
          rq_pair_nxt = '0;
          tile_nxt    = tile_r + TILE_W'(ntx_r);
          rq_col_nxt  = rq_col_r + 1'b1;
          if (rq_col_r == col_last_r) begin
            req_active_nxt = 1'b0;
          end
        end else begin
          rq_pair_nxt = rq_pair_r + 1'b1;
          if (rq_pair_r[2:0] == 3'd7) begin
            tile_nxt = tile_r + TILE_W'(ntx_r);
          end
        end
      end
    end

    if (stop) begin
      req_active_nxt = 1'b0;
    end else if (i_p1_start_valid) begin
      req_active_nxt = 1'b1;
      rq_col_nxt     = '0;
      rq_pair_nxt    = '0;
      rq_tx_nxt      = '0;
      tile_nxt       = '0;
      acc_nxt        = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_active_r <= 1'b0;
      ar_valid_r   <= 1'b0;
      rq_pair_r    <= '0;
    end else begin
      req_active_r <= req_active_nxt;
      ar_valid_r   <= ar_valid_nxt;
      rq_pair_r    <= rq_pair_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rq_col_r <= rq_col_nxt;
    rq_tx_r  <= rq_tx_nxt;
    tile_r   <= tile_nxt;
    acc_r    <= acc_nxt;
    ar_r     <= ar_nxt;
  end

  assign o_rd_ar_valid = ar_valid_r;
  assign o_rd_ar       = ar_r;

  tdbs_fifo #(
      .WIDTH($bits(group_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(order_push),
      .o_ready(order_in_ready),
      .i_data (order_in),
      .o_valid(order_valid),
      .i_ready(order_pop),
      .o_data (order_out),
      .o_count(order_count)
  );

  // ===========================================================================
  // Sequencer
  // ===========================================================================
  logic                    seq_active_r;
  logic                    seq_active_nxt;
  logic   [     COL_W-1:0] sq_col_r;
  logic   [     COL_W-1:0] sq_col_nxt;
  logic   [    LOOP_W-1:0] sq_loop_r;
  logic   [    LOOP_W-1:0] sq_loop_nxt;
  logic   [           1:0] sq_rsub_r;
  logic   [           1:0] sq_rsub_nxt;
  logic   [      TX_W-1:0] sq_tx_r;
  logic   [      TX_W-1:0] sq_tx_nxt;
  logic                    loaded_r;
  logic                    loaded_nxt;
  group_t                  group_r;
  group_t                  group_nxt;
  logic   [  PF_CNT_W-1:0] pf_credit_r;
  logic   [  PF_CNT_W-1:0] pf_credit_nxt;

  logic                    sq_in_frame;
  logic                    sq_need_load;
  logic                    sq_zero;
  logic   [    SLOT_W-1:0] sq_slot;
  logic   [BEAT_LEN_W-1:0] sq_beat_a;
  logic   [BEAT_LEN_W-1:0] sq_beat_b;
  logic                    sq_arrived;
  logic                    sq_issue;
  logic                    sq_tx_end;
  logic                    sq_loop_end;
  logic                    sq_col_end;
  meta_t                   sq_meta;

  // read pipeline
  logic                    s1_valid_r;
  logic                    s1_zero_r;
  logic   [    SLOT_W-1:0] s1_slot_r;
  logic   [BEAT_LEN_W-1:0] s1_beat_r;
  meta_t                   s1_meta_r;
  logic                    s2_valid_r;
  logic                    s2_zero_r;
  meta_t                   s2_meta_r;
  logic   [AXI_DATA_W-1:0] s2_lane0_r;

  // pair queue
  logic                    pf_push;
  logic                    pf_in_ready;
  pair_t                   pf_in;
  logic                    pf_valid;
  logic                    pf_pop;
  pair_t                   pf_out;
  logic   [  PF_CNT_W-1:0] pf_count;

  always_comb begin
    seq_active_nxt = seq_active_r;
    sq_col_nxt = sq_col_r;
    sq_loop_nxt = sq_loop_r;
    sq_rsub_nxt = sq_rsub_r;
    sq_tx_nxt = sq_tx_r;
    loaded_nxt = loaded_r;
    group_nxt = group_r;
    rob_release = '0;
    order_pop = 1'b0;

    sq_in_frame = NL_W'(sq_loop_r) < loops_r;
    sq_need_load = !loaded_r && sq_in_frame && !sq_loop_r[0] && sq_rsub_r == '0 && sq_tx_r == '0;
    sq_slot = group_r.slot[sq_tx_r];
    sq_zero = !sq_in_frame || !group_r.written[sq_tx_r];
    sq_beat_a = {sq_loop_r[0], 1'b0, sq_rsub_r};
    sq_beat_b = {sq_loop_r[0], 1'b1, sq_rsub_r};
    sq_arrived = rob_arrived[sq_slot] > CNT_W'(sq_beat_b);
    sq_tx_end = sq_tx_r == tx_last_r;
    sq_loop_end = sq_tx_end && sq_rsub_r == 2'd3;
    sq_col_end = sq_loop_end && sq_loop_r == loop_last_r;

    sq_issue       = seq_active_r && !stop && !sq_need_load && !s1_valid_r &&
        pf_credit_r != '0 && (sq_zero || sq_arrived);

    sq_meta.col = sq_col_r;
    sq_meta.loop = sq_loop_r;
    sq_meta.rsub = sq_rsub_r;
    sq_meta.tx = sq_tx_r;
    sq_meta.first = sq_loop_r == '0 && sq_rsub_r == '0 && sq_tx_r == '0;
    sq_meta.last = sq_col_end;

    if (seq_active_r && !stop && sq_need_load && order_valid) begin
      order_pop  = 1'b1;
      loaded_nxt = 1'b1;
      group_nxt  = order_out;
    end

    if (sq_issue) begin
      // The group's slots go back after its odd loop
      if (loaded_r && sq_loop_r[0] && sq_loop_end) begin
        loaded_nxt = 1'b0;
        for (int t = 0; t < MAX_TX; t++) begin
          if (TX_W'(t) <= tx_last_r && group_r.written[t]) begin
            rob_release[group_r.slot[t]] = 1'b1;
          end
        end
      end

      if (!sq_tx_end) begin
        sq_tx_nxt = sq_tx_r + 1'b1;
      end else begin
        sq_tx_nxt   = '0;
        sq_rsub_nxt = sq_rsub_r + 1'b1;
        if (sq_rsub_r == 2'd3) begin
          sq_loop_nxt = sq_loop_r + 1'b1;
          if (sq_loop_r == loop_last_r) begin
            sq_loop_nxt = '0;
            sq_col_nxt  = sq_col_r + 1'b1;
            if (sq_col_r == col_last_r) begin
              seq_active_nxt = 1'b0;
            end
          end
        end
      end
    end

    if (stop) begin
      seq_active_nxt = 1'b0;
      loaded_nxt     = 1'b0;
      order_pop      = order_valid;
    end else if (i_p1_start_valid) begin
      seq_active_nxt = 1'b1;
      sq_col_nxt     = '0;
      sq_loop_nxt    = '0;
      sq_rsub_nxt    = '0;
      sq_tx_nxt      = '0;
      loaded_nxt     = 1'b0;
    end

    // ROB reads: lane 0 beat at issue, lane 1 beat a cycle later
    rob_rd_en     = (sq_issue && !sq_zero) || (s1_valid_r && !s1_zero_r);
    rob_rd_slot   = s1_valid_r ? s1_slot_r : sq_slot;
    rob_rd_beat   = s1_valid_r ? s1_beat_r : sq_beat_a;

    pf_push       = s2_valid_r;
    pf_in.meta    = s2_meta_r;
    pf_in.lane0   = s2_zero_r ? '0 : s2_lane0_r;
    pf_in.lane1   = s2_zero_r ? '0 : rob_rd_data;

    pf_credit_nxt = pf_credit_r - PF_CNT_W'(sq_issue) + PF_CNT_W'(pf_pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_active_r <= 1'b0;
      loaded_r     <= 1'b0;
      s1_valid_r   <= 1'b0;
      s2_valid_r   <= 1'b0;
      pf_credit_r  <= PF_CNT_W'(PF_DEPTH);
    end else begin
      seq_active_r <= seq_active_nxt;
      loaded_r     <= loaded_nxt;
      s1_valid_r   <= sq_issue;
      s2_valid_r   <= s1_valid_r;
      pf_credit_r  <= pf_credit_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    sq_col_r   <= sq_col_nxt;
    sq_loop_r  <= sq_loop_nxt;
    sq_rsub_r  <= sq_rsub_nxt;
    sq_tx_r    <= sq_tx_nxt;
    group_r    <= group_nxt;
    s1_zero_r  <= sq_zero;
    s1_slot_r  <= sq_slot;
    s1_beat_r  <= sq_beat_b;
    s1_meta_r  <= sq_meta;
    s2_zero_r  <= s1_zero_r;
    s2_meta_r  <= s1_meta_r;
    s2_lane0_r <= rob_rd_data;
  end

  tdbs_fifo #(
      .WIDTH($bits(pair_t)),
      .DEPTH(PF_DEPTH)
  ) u_pair_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pf_push),
      .o_ready(pf_in_ready),
      .i_data (pf_in),
      .o_valid(pf_valid),
      .i_ready(pf_pop),
      .o_data (pf_out),
      .o_count(pf_count)
  );

  // ===========================================================================
  // Lane output
  // ===========================================================================
  logic [RX_W-1:0] rx_r;
  logic [RX_W-1:0] rx_nxt;
  logic            col_fire;
  logic            stop_r;

  // The output sees a flush or soft reset a cycle late, so no input reaches
  // o_col_valid without a register
  assign o_col_valid = pf_valid && !stop_r;
  always_comb begin
    col_fire      = o_col_valid && i_col_ready;
    pf_pop        = pf_valid && (stop_r || (i_col_ready && rx_r == RX_W'(NUM_RX - 1)));

    o_col.tag     = tag_r;
    o_col.col     = pf_out.meta.col;
    o_col.loop    = pf_out.meta.loop;
    o_col.rsub    = pf_out.meta.rsub;
    o_col.ch      = {pf_out.meta.tx, rx_r};
    o_col.first   = pf_out.meta.first && rx_r == '0;
    o_col.last    = pf_out.meta.last && rx_r == RX_W'(NUM_RX - 1);
    o_col.lane[0] = pf_out.lane0[rx_r*CPLX_W+:CPLX_W];
    o_col.lane[1] = pf_out.lane1[rx_r*CPLX_W+:CPLX_W];

    rx_nxt        = rx_r;
    if (stop_r) begin
      rx_nxt = '0;
    end else if (col_fire) begin
      rx_nxt = rx_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rx_r   <= '0;
      stop_r <= 1'b0;
    end else begin
      rx_r   <= rx_nxt;
      stop_r <= stop;
    end
  end

  // ===========================================================================
  // Frame completion
  // ===========================================================================
  logic frame_active_r;
  logic frame_active_nxt;
  logic err_r;
  logic err_nxt;
  logic done_valid_r;
  logic done_valid_nxt;
  logic done_err_r;

  always_comb begin
    done_valid_nxt   = frame_active_r && !stop && !req_active_r && !ar_valid_r && !rob_pending;
    frame_active_nxt = frame_active_r && !done_valid_nxt && !stop;
    err_nxt          = err_r || (i_rd_r_valid && i_rd_r.err);
    if (i_p1_start_valid && !stop) begin
      frame_active_nxt = 1'b1;
      err_nxt          = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_active_r <= 1'b0;
      err_r          <= 1'b0;
      done_valid_r   <= 1'b0;
    end else begin
      frame_active_r <= frame_active_nxt;
      err_r          <= err_nxt;
      done_valid_r   <= done_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done_valid_nxt) begin
      done_err_r <= err_r;
    end
  end

  assign o_rd_done_valid = done_valid_r;
  assign o_rd_done_tag = tag_r;
  assign o_rd_done_err = done_err_r;
  assign o_rd_idle       = !frame_active_r && !req_active_r && !seq_active_r && !ar_valid_r &&
      !rob_busy && !order_valid && !s1_valid_r && !s2_valid_r && !pf_valid;

  // Queue counts and ready flags are covered by the credit checks below
  logic unused_reader;
  assign unused_reader = ^{i_ctx, order_count, pf_count, pf_in_ready};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rd_ar_valid && !i_rd_ar_ready |=> o_rd_ar_valid && $stable(
      o_rd_ar
  ));

  a_col_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_col_valid && !i_col_ready && !stop_r |=> stop_r || (o_col_valid && $stable(
      o_col
  )));

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_p1_start_valid |-> o_rd_idle);

  a_pair_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_push |-> pf_in_ready);

  a_pair_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_credit_r <= PF_CNT_W'(PF_DEPTH));

  a_order_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_push |-> order_in_ready);

  a_alloc_with_ar :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rob_alloc |=> o_rd_ar_valid);

  a_no_request_when_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop |-> !rob_alloc);

  a_issue_owned_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sq_issue && !sq_zero |-> loaded_r);

  // The order queue and the pairs in the read pipeline are dropped only while
  // the flush is high, so it must last until the reader is idle
  a_flush_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_p1_flush && !o_rd_idle |=> i_p1_flush || i_soft_reset);

  // A group's slots go back only at its last entry, whose lane 1 read follows
  a_release_last_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rob_release != '0 |-> sq_issue && sq_loop_end && sq_loop_r[0]);

  a_no_stale_pair_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop |=> !o_col_valid);
`endif

endmodule
