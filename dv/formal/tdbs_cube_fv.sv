// =============================================================================
// tdbs_cube_fv.sv : cube reader formal harness with reordering memory
// =============================================================================

// The memory returns any outstanding burst's next beat in any cycle, so
// bursts come back out of order across IDs and interleaved beat by beat. The
// frame is 128 samples by 32 loops (16 columns, 16 loop pairs).
module tdbs_cube_fv
  import tdbs_pkg::*;
#(
    parameter bit FLUSH = 1'b1,
    parameter bit DATA  = 1'b1
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_start_req,
    input logic [              1:0] i_ntx,
    input logic [MAX_PAIRS/8*3-1:0] i_written,
    input logic                     i_flush_req,
    input logic                     i_ar_ready,
    input logic                     i_r_go,
    input logic [              3:0] i_r_slot,
    input logic                     i_col_ready
);

  localparam int SLOTS = MAX_OUTSTANDING;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int PAIRS = 16;
  localparam int COLS = 16;
  localparam int LOOPS = 32;
  localparam int CNT_W = $clog2(BURST_BEATS + 1);
  localparam int GROUP_W = 6;

  // ===========================================================================
  // Reset bookkeeping
  // ===========================================================================
  logic rst_seen_r = 1'b0;
  logic checking;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rst_seen_r <= 1'b1;
  end

  assign checking = i_rst_n && rst_seen_r;

`ifdef FORMAL
  logic [1:0] init_count_r = 2'd0;
  always_ff @(posedge i_clk) begin
    if (init_count_r != 2'd2) init_count_r <= init_count_r + 2'd1;
  end
  always_comb assume (i_rst_n == (init_count_r == 2'd2));
`endif

  // ===========================================================================
  // Frame context and written map
  // ===========================================================================
  logic               active_r;
  logic               flush_r;
  logic [  NTX_W-1:0] ntx_r;
  logic [PAIRS*3-1:0] map_r;
  logic               p1_start;
  logic               rd_idle;
  ctx_t [NUM_CTX-1:0] ctx;

  always_comb begin
    ctx                  = '0;
    ctx[0].valid         = 1'b1;
    ctx[0].cfg.n_samples = NS_W'(128);
    ctx[0].cfg.n_loops   = NL_W'(LOOPS);
    ctx[0].cfg.n_tx      = ntx_r;
    ctx[0].log2_nr       = LOG2N_W'(7);
    ctx[0].log2_nd       = LOG2N_W'(5);
  end

  assign p1_start = checking && !active_r && rd_idle && i_start_req;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ntx_r <= NTX_W'(1);
      map_r <= '0;
    end else if (!active_r && !p1_start) begin
      ntx_r <= (i_ntx == 2'd0) ? NTX_W'(1) : i_ntx;
      map_r <= i_written;
    end
  end

  // ===========================================================================
  // Reader under test
  // ===========================================================================
  logic                             ar_valid;
  dma_ar_t                          ar;
  logic                             r_valid;
  dma_r_t                           r;
  logic                             col_valid;
  col_smp_t                         col;
  logic                             done_valid;
  logic     [            TAG_W-1:0] done_tag;
  logic                             done_err;
  logic                             map_buf;
  logic     [$clog2(MAX_PAIRS)-1:0] map_pair;
  logic     [           MAX_TX-1:0] map_written;

  assign map_written = (map_pair < PAIRS) ? map_r[map_pair[3:0]*3+:3] : '0;

  tdbs_cube_rd u_rd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx           (ctx),
      .i_soft_reset    (1'b0),
      .i_p1_start_valid(p1_start),
      .i_p1_start_tag  (TAG_W'(0)),
      .i_p1_flush      (flush_r),
      .o_rd_ar_valid   (ar_valid),
      .i_rd_ar_ready   (i_ar_ready),
      .o_rd_ar         (ar),
      .i_rd_r_valid    (r_valid),
      .i_rd_r          (r),
      .o_col_valid     (col_valid),
      .i_col_ready     (i_col_ready),
      .o_col           (col),
      .o_rd_done_valid (done_valid),
      .o_rd_done_tag   (done_tag),
      .o_rd_done_err   (done_err),
      .o_rd_idle       (rd_idle),
      .o_map_buf       (map_buf),
      .o_map_pair      (map_pair),
      .i_map_written   (map_written)
  );

  // Flush held until the reader is idle, as ctl does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      flush_r  <= 1'b0;
    end else begin
      // The frame ends when the reader is idle again, after its last sample
      if (active_r && rd_idle) active_r <= 1'b0;
      if (p1_start) active_r <= 1'b1;
      if (FLUSH && active_r && !rd_idle && i_flush_req) flush_r <= 1'b1;
      if (flush_r && rd_idle) begin
        flush_r  <= 1'b0;
        active_r <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Memory: bursts by ID, any order across IDs, in order within one
  // ===========================================================================
  logic [ SLOTS-1:0]                 out_r;
  logic [ SLOTS-1:0][     CNT_W-1:0] sent_r;
  logic [ SLOTS-1:0][AXI_ADDR_W-9:0] burst_r;
  logic                              ar_take;
  logic [SLOT_W-1:0]                 ar_slot;

  // Beat word of byte address X: every RX sample holds the burst, beat and RX
  function automatic logic [AXI_DATA_W-1:0] beat_word(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_DATA_W-1:0] word;
    for (int rx = 0; rx < NUM_RX; rx++) begin
      word[rx*CPLX_W+:CPLX_W] = {addr[23:8], 4'd0, addr[7:4], 6'd0, 2'(rx)};
    end
    return word;
  endfunction

  assign ar_take = ar_valid && i_ar_ready;
  assign ar_slot = ar.slot[SLOT_W-1:0];

  always_comb begin
    r_valid = i_r_go && out_r[i_r_slot];
    r       = '0;
    r.slot  = i_r_slot;
    r.last  = sent_r[i_r_slot] == CNT_W'(BURST_BEATS - 1);
    r.err   = 1'b0;
    if (DATA) r.data = beat_word({burst_r[i_r_slot], 8'd0} + AXI_ADDR_W'({sent_r[i_r_slot], 4'd0}));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_r  <= '0;
      sent_r <= '0;
    end else begin
      if (r_valid) begin
        sent_r[i_r_slot] <= sent_r[i_r_slot] + 1'b1;
        if (r.last) out_r[i_r_slot] <= 1'b0;
      end
      if (ar_take) begin
        out_r[ar_slot]   <= 1'b1;
        sent_r[ar_slot]  <= '0;
        burst_r[ar_slot] <= ar.addr[AXI_ADDR_W-1:8];
      end
    end
  end

  // ===========================================================================
  // Slot shadow: owner burst, beats arrived, beats read, group number
  // ===========================================================================
  logic                  rob_alloc;
  logic [    SLOT_W-1:0] alloc_slot;
  logic                  rd_en;
  logic [    SLOT_W-1:0] rd_slot;
  logic [BEAT_LEN_W-1:0] rd_beat;
  logic [     SLOTS-1:0] release_mask;
  logic                  release_all;

  assign rob_alloc    = u_rd.rob_alloc;
  assign alloc_slot   = u_rd.rob_alloc_slot;
  assign rd_en        = u_rd.rob_rd_en;
  assign rd_slot      = u_rd.rob_rd_slot;
  assign rd_beat      = u_rd.rob_rd_beat;
  assign release_mask = u_rd.rob_release;
  assign release_all  = flush_r;

  logic req_active;
  assign req_active = u_rd.req_active_r;

  logic [  SLOTS-1:0]                  live_r;
  logic [  SLOTS-1:0]                  done_r;
  logic [  SLOTS-1:0]                  flushed_r;
  logic [  SLOTS-1:0]                  free_now;
  logic [  SLOTS-1:0]                  free_short;
  logic [  SLOTS-1:0][BURST_BEATS-1:0] read_now;
  logic [  SLOTS-1:0][      CNT_W-1:0] arrived_r;
  logic [  SLOTS-1:0][BURST_BEATS-1:0] read_r;
  logic [  SLOTS-1:0][    GROUP_W-1:0] group_r;
  logic [  SLOTS-1:0][       TX_W-1:0] txof_r;
  logic [GROUP_W-1:0]                  alloc_group_r;
  logic [GROUP_W-1:0]                  pop_group_r;
  logic                                group_end;

  // A group closes with the request of its last TX, written or not
  assign group_end = u_rd.order_push;

  // A slot is free again once its consumer is done and all beats are in. The
  // last beat may be read in that same cycle.
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      read_now[s] = read_r[s];
      if (rd_en && (rd_slot == SLOT_W'(s))) read_now[s][rd_beat] = 1'b1;
      free_now[s]   = live_r[s] && done_r[s] && (arrived_r[s] == CNT_W'(BURST_BEATS));
      free_short[s] = free_now[s] && !flushed_r[s] && !(&read_now[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r        <= '0;
      done_r        <= '0;
      flushed_r     <= '0;
      arrived_r     <= '0;
      read_r        <= '0;
      alloc_group_r <= '0;
      pop_group_r   <= '0;
    end else begin
      if (r_valid) arrived_r[i_r_slot] <= arrived_r[i_r_slot] + 1'b1;
      if (rd_en) read_r[rd_slot][rd_beat] <= 1'b1;
      if (u_rd.order_pop) pop_group_r <= pop_group_r + 1'b1;
      if (p1_start) pop_group_r <= '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (release_mask[s] || (release_all && live_r[s])) done_r[s] <= 1'b1;
        if (release_all && live_r[s]) flushed_r[s] <= 1'b1;
        if (free_now[s]) live_r[s] <= 1'b0;
      end
      if (group_end) alloc_group_r <= alloc_group_r + 1'b1;
      if (p1_start) alloc_group_r <= '0;
      if (rob_alloc) begin
        live_r[alloc_slot]    <= 1'b1;
        done_r[alloc_slot]    <= 1'b0;
        flushed_r[alloc_slot] <= 1'b0;
        arrived_r[alloc_slot] <= '0;
        read_r[alloc_slot]    <= '0;
        group_r[alloc_slot]   <= alloc_group_r;
        txof_r[alloc_slot]    <= u_rd.rq_tx_r;
      end
    end
  end

  // ===========================================================================
  // Output order from the specification
  // ===========================================================================
  // Position of the next lane transfer: column, loop, range offset, channel
  logic [ COL_W-1:0] exp_col_r;
  logic [LOOP_W-1:0] exp_loop_r;
  logic [       1:0] exp_rsub_r;
  logic [  TX_W-1:0] exp_tx_r;
  logic [  RX_W-1:0] exp_rx_r;
  logic              exp_live_r;
  logic              col_take;
  logic [CPLX_W-1:0] exp_lane0;
  logic [CPLX_W-1:0] exp_lane1;

  assign col_take = col_valid && i_col_ready;

  // Byte address of a cube beat (range bin, loop, TX), buffer base 0
  function automatic logic [AXI_ADDR_W-1:0] cube_addr(
      input int unsigned bin, input int unsigned loop, input int unsigned tx,
      input int unsigned ntx);
    int unsigned groups;
    groups = (LOOPS + 15) / 16;
    return AXI_ADDR_W'((((((bin / 8) * groups + loop / 16) * ntx + tx) * 8 + (loop / 2) % 8) * 256) +
                       (8 * (loop % 2) + bin % 8) * 16);
  endfunction

  always_comb begin
    logic written;
    written   = map_r[(int'(exp_loop_r)/2)*3+int'(exp_tx_r)];
    exp_lane0 = '0;
    exp_lane1 = '0;
    if (written) begin
      exp_lane0 = beat_word(cube_addr(8 * exp_col_r + exp_rsub_r, exp_loop_r, exp_tx_r, ntx_r)) [
          exp_rx_r*CPLX_W+:CPLX_W];
      exp_lane1 = beat_word(cube_addr(8 * exp_col_r + 4 + exp_rsub_r, exp_loop_r, exp_tx_r, ntx_r))
          [exp_rx_r*CPLX_W+:CPLX_W];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      exp_live_r <= 1'b0;
      exp_col_r  <= '0;
      exp_loop_r <= '0;
      exp_rsub_r <= '0;
      exp_tx_r   <= '0;
      exp_rx_r   <= '0;
    end else begin
      if (col_take) begin
        exp_rx_r <= exp_rx_r + 1'b1;
        if (exp_rx_r == RX_W'(NUM_RX - 1)) begin
          exp_tx_r <= exp_tx_r + 1'b1;
          if (NTX_W'(exp_tx_r) == ntx_r - 1'b1) begin
            exp_tx_r   <= '0;
            exp_rsub_r <= exp_rsub_r + 1'b1;
            if (exp_rsub_r == 2'd3) begin
              exp_loop_r <= exp_loop_r + 1'b1;
              if (exp_loop_r == LOOP_W'(LOOPS - 1)) begin
                exp_loop_r <= '0;
                exp_col_r  <= exp_col_r + 1'b1;
              end
            end
          end
        end
      end
      if (flush_r) exp_live_r <= 1'b0;
      if (p1_start) begin
        exp_live_r <= 1'b1;
        exp_col_r  <= '0;
        exp_loop_r <= '0;
        exp_rsub_r <= '0;
        exp_tx_r   <= '0;
        exp_rx_r   <= '0;
      end
    end
  end

  // Frame completion, at the last sample of the last column
  logic last_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || p1_start) last_seen_r <= 1'b0;
    else if (col_take && col.last && (col.col == COL_W'(COLS - 1))) last_seen_r <= 1'b1;
  end

  // ===========================================================================
  // Properties for SymbiYosys
  // ===========================================================================
`ifdef FORMAL
  // The lane and word proofs take the slot helpers as assumptions, because
  // the slot proof closes them by induction on the same reader
`ifdef FV_HELP_ASSUMED
`define FV_HELPER assume
`else
`define FV_HELPER assert
`endif

  // A slot is allocated only when its last burst is complete and consumed
  a_alloc_free :
  assert property (@(posedge i_clk) !checking || !rob_alloc || !live_r[alloc_slot]);
  // An ID on the bus is never one with beats still outstanding
  a_ar_slot_free :
  assert property (@(posedge i_clk) !checking || !ar_take || !out_r[ar_slot]);
  // A beat leaves only after it arrived
  a_read_arrived :
  assert property (@(posedge i_clk) !checking || !rd_en ||
                   (live_r[rd_slot] && (arrived_r[rd_slot] > CNT_W'(rd_beat))));
  a_release_live :
  assert property (@(posedge i_clk) !checking || ((release_mask & ~live_r) == '0));
  // The buffer is reported free only when every burst has returned
  a_done_returned :
  assert property (@(posedge i_clk) !checking || !done_valid ||
                   ((out_r == '0) && !ar_valid && !req_active));
`ifdef FV_HELP
  // Induction helpers: the ROB, the memory and the reader's queued groups
  // agree with the slot shadow
  function automatic logic group_owned(input logic [14:0] group, input logic [2:0] bursts,
                                       input logic [SLOTS-1:0] live, input logic [SLOTS-1:0] done);
    logic owned;
    owned = 1'b1;
    for (int t = 0; t < MAX_TX; t++) begin
      if ((3'(t) < bursts) && group[12+t] && (!live[group[4*t+:4]] || done[group[4*t+:4]])) begin
        owned = 1'b0;
      end
    end
    return owned;
  endfunction

  logic queued_owned;
  logic [SLOTS-1:0][1:0] refs;
  logic refs_ok;

  // Count the references to each slot from the group being read, the queued
  // groups and the group being requested
  function automatic logic [SLOTS-1:0][1:0] add_refs(
      input logic [SLOTS-1:0][1:0] counts, input logic [14:0] group, input logic [2:0] bursts);
    logic [SLOTS-1:0][1:0] next;
    next = counts;
    for (int t = 0; t < MAX_TX; t++) begin
      if ((3'(t) < bursts) && group[12+t] && (next[group[4*t+:4]] != 2'd3)) begin
        next[group[4*t+:4]] = next[group[4*t+:4]] + 2'd1;
      end
    end
    return next;
  endfunction

  always_comb begin
    queued_owned = 1'b1;
    refs = '0;
    for (int i = 0; i < 16; i++) begin
      if (4'(4'(i) - u_rd.u_order_fifo.rd_ptr_r) < 5'(u_rd.u_order_fifo.count_r)) begin
        if (!group_owned(u_rd.u_order_fifo.mem_r[i], 3'(ntx_r), live_r, done_r))
          queued_owned = 1'b0;
        refs = add_refs(refs, u_rd.u_order_fifo.mem_r[i], 3'(ntx_r));
      end
    end
    if (u_rd.loaded_r) refs = add_refs(refs, u_rd.group_r, 3'(ntx_r));
    if (req_active) refs = add_refs(refs, u_rd.acc_r, 3'(u_rd.rq_tx_r));

    // Every slot still owned by a group is referenced exactly once
    refs_ok = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      if (refs[s] > 2'd1) refs_ok = 1'b0;
      if (live_r[s] && !done_r[s] && (refs[s] != 2'd1)) refs_ok = 1'b0;
    end
  end

  h_rob :
  `FV_HELPER property (@(posedge i_clk) !checking || (
      (u_rd.u_rob.busy_r == live_r) && (u_rd.u_rob.released_r == done_r) &&
      (u_rd.u_rob.count_r == arrived_r)));
  h_memory :
  `FV_HELPER property (@(posedge i_clk) !checking || (
      ((out_r & ~live_r) == '0) &&
      (!ar_valid || (live_r[ar_slot] && !out_r[ar_slot] && (arrived_r[ar_slot] == '0)))));
  for (genvar s = 0; s < SLOTS; s++) begin : g_help
    h_slot :
    `FV_HELPER property (@(posedge i_clk) !checking || (
        (arrived_r[s] <= CNT_W'(BURST_BEATS)) &&
        (!out_r[s] || ((sent_r[s] == arrived_r[s]) && (arrived_r[s] != CNT_W'(BURST_BEATS)))) &&
        (!live_r[s] || (arrived_r[s] == CNT_W'(BURST_BEATS)) || out_r[s] ||
         (ar_valid && (ar_slot == SLOT_W'(s))))));
  end
  h_groups :
  `FV_HELPER property (@(posedge i_clk) !checking || flush_r || ((!u_rd.loaded_r || group_owned(
      u_rd.group_r, 3'(ntx_r), live_r, done_r
  )) && (!req_active || group_owned(
      u_rd.acc_r, 3'(u_rd.rq_tx_r), live_r, done_r
  )) && queued_owned && refs_ok));
  h_order_fifo :
  `FV_HELPER property (@(posedge i_clk) !checking || (
      (u_rd.u_order_fifo.count_r <= 5'd16) &&
      (u_rd.u_order_fifo.valid_r == (u_rd.u_order_fifo.count_r != '0)) &&
      (!u_rd.u_order_fifo.ready_r || (u_rd.u_order_fifo.count_r != 5'd16)) &&
      (u_rd.u_order_fifo.wr_ptr_r == 4'(u_rd.u_order_fifo.rd_ptr_r + 4'(u_rd.u_order_fifo.count_r)))));
  h_frame :
  `FV_HELPER property (@(posedge i_clk) !checking || (
      (ntx_r != '0) && (!active_r || ((u_rd.ntx_r == ntx_r) && (u_rd.tx_last_r == TX_W'(ntx_r - 1'b1)) &&
                                      (u_rd.rq_tx_r <= u_rd.tx_last_r) &&
                                      (u_rd.sq_tx_r <= u_rd.tx_last_r) &&
                                      (u_rd.loops_r == NL_W'(LOOPS)) &&
                                      (u_rd.loop_last_r == LOOP_W'(LOOPS - 1)) &&
                                      (u_rd.col_last_r == COL_W'(COLS - 1)) &&
                                      (u_rd.pair_last_r == 7'(PAIRS - 1)) &&
                                      (u_rd.sq_loop_r < LOOP_W'(LOOPS)) &&
                                      (!u_rd.loaded_r || u_rd.seq_active_r) &&
                                      (!u_rd.seq_active_r || u_rd.loaded_r ||
                                       (!u_rd.sq_loop_r[0] && (u_rd.sq_rsub_r == '0) &&
                                        (u_rd.sq_tx_r == '0))))) &&
      (active_r || (!req_active && !u_rd.loaded_r && !u_rd.seq_active_r && !ar_valid &&
                    (live_r == '0) && (out_r == '0) &&
                    (u_rd.u_order_fifo.count_r == '0) && !u_rd.s1_valid_r && !flush_r))));
  h_second_read :
  `FV_HELPER property (@(posedge i_clk) !checking || !u_rd.s1_valid_r || u_rd.s1_zero_r ||
                   (live_r[u_rd.s1_slot_r] && (arrived_r[u_rd.s1_slot_r] > CNT_W'(u_rd.s1_beat_r))));
`endif

`ifdef FV_ORDER
  a_read_once :
  assert property (@(posedge i_clk) !checking || !rd_en || !read_r[rd_slot][rd_beat]);
  // A slot is freed only after every beat of its burst was read, unless flushed
  a_free_all_read :
  assert property (@(posedge i_clk) !checking || (free_short == '0));
  // Every beat read belongs to the group taken last from the request queue
  a_read_order :
  assert property (@(posedge i_clk) !checking || !rd_en ||
                   (group_r[rd_slot] == GROUP_W'(pop_group_r - 1'b1)));
`endif

`ifdef FV_ORDER_HELP
  // Induction helpers: group numbers follow the request queue, and the beats
  // read so far follow the sequencer position
  function automatic logic [BURST_BEATS-1:0] read_so_far(input int unsigned tx);
    logic [BURST_BEATS-1:0] mask;
    logic                   odd;
    odd  = u_rd.sq_loop_r[0];
    mask = odd ? 16'h00FF : 16'h0000;
    for (int r = 0; r < 4; r++) begin
      if ((2'(r) < u_rd.sq_rsub_r) || ((2'(r) == u_rd.sq_rsub_r) && (TX_W'(tx) < u_rd.sq_tx_r))) begin
        mask[8*odd+r]   = 1'b1;
        mask[8*odd+4+r] = 1'b1;
      end
    end
    return mask;
  endfunction

  logic order_ok;
  logic [5:0] order_parts;
  always_comb begin
    logic [14:0] entry;
    logic [SLOT_W-1:0] slot;
    logic [BURST_BEATS-1:0] expect_mask;
    order_parts    = '1;
    order_parts[0] = alloc_group_r == GROUP_W'(pop_group_r + GROUP_W'(u_rd.u_order_fifo.count_r));
    for (int i = 0; i < 16; i++) begin
      entry = u_rd.u_order_fifo.mem_r[i];
      if (4'(4'(i) - u_rd.u_order_fifo.rd_ptr_r) < 5'(u_rd.u_order_fifo.count_r)) begin
        for (int t = 0; t < MAX_TX; t++) begin
          slot = entry[4*t+:4];
          if ((3'(t) < 3'(ntx_r)) && entry[12+t] &&
              ((group_r[slot] != GROUP_W'(pop_group_r + GROUP_W'(4'(4'(i) - u_rd.u_order_fifo.rd_ptr_r)))) ||
               (txof_r[slot] != TX_W'(t))))
            order_parts[1] = 1'b0;
        end
      end
    end
    if (req_active) begin
      for (int t = 0; t < MAX_TX; t++) begin
        slot = u_rd.acc_r[4*t+:4];
        if ((TX_W'(t) < u_rd.rq_tx_r) && u_rd.acc_r[12+t] &&
            ((group_r[slot] != alloc_group_r) || (txof_r[slot] != TX_W'(t))))
          order_parts[2] = 1'b0;
      end
    end
    if (u_rd.loaded_r) begin
      for (int t = 0; t < MAX_TX; t++) begin
        slot = u_rd.group_r.slot[t];
        if ((3'(t) < 3'(ntx_r)) && u_rd.group_r.written[t] &&
            ((group_r[slot] != GROUP_W'(pop_group_r - 1'b1)) || (txof_r[slot] != TX_W'(t)))) begin
          order_parts[3] = 1'b0;
        end
      end
    end
    // Beats read so far, by slot: all for a released burst, those before the
    // sequencer position for the group being read, none for a queued group
    for (int k = 0; k < SLOTS; k++) begin
      if (live_r[k] && !flushed_r[k]) begin
        if (done_r[k]) expect_mask = '1;
        else if (u_rd.loaded_r && (group_r[k] == GROUP_W'(pop_group_r - 1'b1)))
          expect_mask = read_so_far(txof_r[k]);
        else expect_mask = '0;
        if (u_rd.s1_valid_r && !u_rd.s1_zero_r && (u_rd.s1_slot_r == SLOT_W'(k))) begin
          expect_mask[u_rd.s1_beat_r] = 1'b0;
        end
        if (read_r[k] != expect_mask) order_parts[done_r[k]?4 : 5] = 1'b0;
      end
    end
  end

  assign order_ok = &order_parts;

  // Position issued just before the sequencer's current one
  logic            prev_odd;
  logic [     1:0] prev_rsub;
  logic [TX_W-1:0] prev_tx;

  always_comb begin
    prev_odd  = u_rd.sq_loop_r[0];
    prev_rsub = u_rd.sq_rsub_r;
    prev_tx   = u_rd.sq_tx_r - 1'b1;
    if (u_rd.sq_tx_r == '0) begin
      prev_tx   = u_rd.tx_last_r;
      prev_rsub = u_rd.sq_rsub_r - 1'b1;
      if (u_rd.sq_rsub_r == '0) prev_odd = !u_rd.sq_loop_r[0];
    end
  end

  h_flushed :
  `FV_HELPER property (@(posedge i_clk) !checking || (
      ((flushed_r & ~done_r) == '0) && (flush_r || !active_r || ((live_r & flushed_r) == '0))));
  h_order :
  `FV_HELPER property (@(posedge i_clk) !checking || !active_r || flush_r || order_ok);
  h_second_beat :
  `FV_HELPER property (@(posedge i_clk) !checking || !active_r || flush_r || !u_rd.s1_valid_r || (
      (u_rd.s1_beat_r == {prev_odd, 1'b1, prev_rsub}) &&
      !(u_rd.loaded_r && !u_rd.sq_loop_r[0] && (u_rd.sq_rsub_r == '0) && (u_rd.sq_tx_r == '0)) &&
      (u_rd.s1_zero_r || (u_rd.group_r.written[prev_tx] && (u_rd.s1_slot_r == u_rd.group_r.slot[prev_tx])))));
  h_second_group :
  `FV_HELPER property (@(posedge i_clk) !checking || !u_rd.s1_valid_r || u_rd.s1_zero_r ||
                   (group_r[u_rd.s1_slot_r] == GROUP_W'(pop_group_r - 1'b1)));
`endif

`ifdef FV_LANES
  // The word proof takes the lane helpers as assumptions, because the lane
  // proof closes them on a data-free reorder buffer
`ifdef FV_LANES_ASSUMED
`define FV_LANE_HELPER assume
`else
`define FV_LANE_HELPER assert
`endif

  // ===========================================================================
  // Lane positions along the read path
  // ===========================================================================
  localparam int POS_W = 16;
  localparam int PAIR_W = 2 * AXI_DATA_W + COL_W + LOOP_W + TX_W + 4;
  localparam int LANE_W = AXI_DATA_W;

  typedef struct packed {
    logic [COL_W-1:0]  col;
    logic [LOOP_W-1:0] loop;
    logic [1:0]        rsub;
    logic [TX_W-1:0]   tx;
    logic              first;
    logic              last;
  } meta_t;

  // Products with N_tx are written as shifts and adds, because a general
  // multiplier makes the induction steps far slower
  function automatic logic [POS_W-1:0] times_ntx(input logic [POS_W-1:0] value);
    return (ntx_r[1] ? (value << 1) : '0) + (ntx_r[0] ? value : '0);
  endfunction

  // Lane transfer index in output order, for a loop below 32
  function automatic logic [POS_W-1:0] position(input logic [COL_W-1:0] col,
                                                input logic [LOOP_W-1:0] loop,
                                                input logic [1:0] rsub, input logic [TX_W-1:0] tx);
    return times_ntx(POS_W'({col, loop[4:0], rsub})) + POS_W'(tx);
  endfunction

  // Burst address bits 39:8 of one group (column, loop pair) and TX
  function automatic logic [AXI_ADDR_W-9:0] burst_of(input logic [7:0] group,
                                                     input logic [TX_W-1:0] tx);
    logic [POS_W-1:0] tile;
    tile = times_ntx(POS_W'({group[7:4], group[3]})) + POS_W'(tx);
    return (AXI_ADDR_W - 8)'({tile[11:0], group[2:0]});
  endfunction

  function automatic logic written_at(input meta_t meta);
    return map_r[(int'(meta.loop)/2)*3+int'(meta.tx)];
  endfunction

  function automatic logic meta_at(input meta_t meta, input logic [POS_W-1:0] pos);
    return (meta.col < COL_W'(COLS)) && (meta.loop < LOOP_W'(LOOPS)) &&
        (meta.tx <= u_rd.tx_last_r) && (position(meta.col, meta.loop, meta.rsub, meta.tx) == pos) &&
        (meta.first == ((meta.loop == '0) && (meta.rsub == '0) && (meta.tx == '0))) &&
        (meta.last == ((meta.loop == LOOP_W'(LOOPS - 1)) && (meta.rsub == 2'd3) &&
                       (meta.tx == u_rd.tx_last_r)));
  endfunction

  // Column of each slot, which with the low group bits names its group
  logic [SLOTS-1:0][3:0] colof_r;
  logic [SLOTS-1:0][7:0] slot_group;

  always_ff @(posedge i_clk) begin
    if (rob_alloc) colof_r[alloc_slot] <= u_rd.rq_col_r[3:0];
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) slot_group[s] = {colof_r[s], group_r[s][3:0]};
  end

  meta_t               s1_meta;
  meta_t               s2_meta;
  meta_t [3:0]         queue_meta;
  logic  [3:0][LANE_W-1:0] queue_lane0;
  logic  [3:0][LANE_W-1:0] queue_lane1;
  logic  [POS_W-1:0]   exp_pos;
  logic  [POS_W-1:0]   sq_pos;
  logic  [POS_W-1:0]   frame_end;
  logic  [POS_W-1:0]   queued;
  logic  [      5:0]   lane_parts;

  always_comb begin
    logic [PAIR_W-1:0] entry;
    for (int k = 0; k < 4; k++) begin
      entry          = u_rd.u_pair_fifo.mem_r[2'(u_rd.u_pair_fifo.rd_ptr_r+2'(k))];
      queue_meta[k]  = entry[PAIR_W-1-:$bits(meta_t)];
      queue_lane0[k] = entry[2*LANE_W-1:LANE_W];
      queue_lane1[k] = entry[LANE_W-1:0];
    end
  end

  assign s1_meta   = u_rd.s1_meta_r;
  assign s2_meta   = u_rd.s2_meta_r;
  assign exp_pos   = position(exp_col_r, exp_loop_r, exp_rsub_r, exp_tx_r);
  assign sq_pos    = position(u_rd.sq_col_r, u_rd.sq_loop_r, u_rd.sq_rsub_r, u_rd.sq_tx_r);
  assign frame_end = position(COL_W'(COLS), '0, '0, '0);
  assign queued    = POS_W'(u_rd.u_pair_fifo.count_r) + POS_W'(u_rd.s2_valid_r) +
      POS_W'(u_rd.s1_valid_r);

  always_comb begin
    logic [        14:0] group;
    logic [        7:0] number;
    lane_parts = '1;

    // Output position and the pair queue behind it
    lane_parts[0] = exp_live_r && (exp_rx_r == u_rd.rx_r) && (exp_loop_r < LOOP_W'(LOOPS)) &&
        (exp_tx_r <= u_rd.tx_last_r) && (exp_col_r <= COL_W'(COLS)) &&
        ((exp_col_r != COL_W'(COLS)) || ((exp_pos == frame_end) && (exp_rx_r == '0))) &&
        (last_seen_r == (exp_pos == frame_end)) && (exp_pos + queued <= frame_end) &&
        (4'(u_rd.pf_credit_r) + 4'(queued) == 4'd4);
    for (int k = 0; k < 4; k++) begin
      if ((3'(k) < u_rd.u_pair_fifo.count_r) && !meta_at(queue_meta[k], exp_pos + POS_W'(k)))
        lane_parts[1] = 1'b0;
    end

    // Read pipeline: lane 0 beat read at issue, lane 1 beat a cycle later
    if (u_rd.s2_valid_r && (!meta_at(s2_meta, exp_pos + POS_W'(u_rd.u_pair_fifo.count_r)) ||
                            (u_rd.s2_zero_r == written_at(s2_meta))))
      lane_parts[2] = 1'b0;
    if (u_rd.s1_valid_r && (!meta_at(s1_meta, exp_pos + queued - 1'b1) ||
                            (u_rd.s1_zero_r == written_at(s1_meta)) ||
                            (!u_rd.s1_zero_r &&
                             (!live_r[u_rd.s1_slot_r] ||
                              (slot_group[u_rd.s1_slot_r] != {s1_meta.col[3:0], s1_meta.loop[4:1]}) ||
                              (txof_r[u_rd.s1_slot_r] != s1_meta.tx) ||
                              (u_rd.s1_beat_r != {s1_meta.loop[0], 1'b1, s1_meta.rsub})))))
      lane_parts[2] = 1'b0;

    // Sequencer position and the group it reads
    if (u_rd.seq_active_r) begin
      if ((u_rd.sq_col_r >= COL_W'(COLS)) || (sq_pos != exp_pos + queued) ||
          (pop_group_r != GROUP_W'({u_rd.sq_col_r[1:0], u_rd.sq_loop_r[4:1]} + u_rd.loaded_r)))
        lane_parts[3] = 1'b0;
    end else if ((u_rd.sq_col_r != COL_W'(COLS)) || (u_rd.sq_loop_r != '0) ||
                 (u_rd.sq_rsub_r != '0) || (u_rd.sq_tx_r != '0) || (exp_pos + queued != frame_end)) begin
      lane_parts[3] = 1'b0;
    end
    for (int t = 0; t < MAX_TX; t++) begin
      if (u_rd.loaded_r && (TX_W'(t) <= u_rd.tx_last_r) &&
          (u_rd.group_r.written[t] != map_r[int'(u_rd.sq_loop_r[4:1])*3+t]))
        lane_parts[3] = 1'b0;
    end

    // Requests: group number, tile and written flags
    if (u_rd.req_active_r &&
        ((u_rd.rq_col_r >= COL_W'(COLS)) || (u_rd.rq_pair_r >= 7'(PAIRS)) ||
         (alloc_group_r != GROUP_W'({u_rd.rq_col_r[1:0], u_rd.rq_pair_r[3:0]})) ||
         (u_rd.tile_r != 12'(times_ntx(POS_W'({u_rd.rq_col_r[3:0], u_rd.rq_pair_r[3]}))))))
      lane_parts[4] = 1'b0;
    if ((!u_rd.req_active_r && (alloc_group_r != '0)) || (u_rd.base_r != '0)) lane_parts[4] = 1'b0;
    if (u_rd.req_active_r && (9'({u_rd.rq_col_r[4:0], u_rd.rq_pair_r[3:0]}) !=
                              9'({u_rd.sq_col_r[4:0], u_rd.sq_loop_r[4:1]}) + 9'(u_rd.loaded_r) +
                              9'(u_rd.u_order_fifo.count_r)))
      lane_parts[4] = 1'b0;
    for (int t = 0; t < MAX_TX; t++) begin
      if (u_rd.req_active_r && (TX_W'(t) < u_rd.rq_tx_r) &&
          (u_rd.acc_r.written[t] != map_r[int'(u_rd.rq_pair_r[3:0])*3+t]))
        lane_parts[4] = 1'b0;
    end
    for (int i = 0; i < 16; i++) begin
      group  = u_rd.u_order_fifo.mem_r[i];
      number = 8'({u_rd.sq_col_r[3:0], u_rd.sq_loop_r[4:1]} + u_rd.loaded_r +
                  4'(4'(i) - u_rd.u_order_fifo.rd_ptr_r));
      for (int t = 0; t < MAX_TX; t++) begin
        if ((4'(4'(i) - u_rd.u_order_fifo.rd_ptr_r) < 5'(u_rd.u_order_fifo.count_r)) &&
            (3'(t) < 3'(ntx_r)) && ((group[12+t] != map_r[int'(number[3:0])*3+t]) ||
                                    (group[12+t] && (colof_r[group[4*t+:4]] != number[7:4]))))
          lane_parts[4] = 1'b0;
      end
    end

    // Columns of the slots the loaded and the accumulating groups hold
    for (int t = 0; t < MAX_TX; t++) begin
      if (u_rd.loaded_r && (TX_W'(t) <= u_rd.tx_last_r) && u_rd.group_r.written[t] &&
          (colof_r[u_rd.group_r.slot[t]] != u_rd.sq_col_r[3:0]))
        lane_parts[4] = 1'b0;
      if (u_rd.req_active_r && (TX_W'(t) < u_rd.rq_tx_r) && u_rd.acc_r.written[t] &&
          (colof_r[u_rd.acc_r.slot[t]] != u_rd.rq_col_r[3:0]))
        lane_parts[4] = 1'b0;
    end

    // Burst addresses on the bus and in the memory
    if (ar_valid && (ar.addr != {burst_of(slot_group[ar_slot], txof_r[ar_slot]), 8'h00}))
      lane_parts[5] = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (live_r[s] && ((txof_r[s] > u_rd.tx_last_r) || (colof_r[s][1:0] != group_r[s][5:4]) ||
                        (!(ar_valid && (ar_slot == SLOT_W'(s))) &&
                         (burst_r[s] != burst_of(slot_group[s], txof_r[s])))))
        lane_parts[5] = 1'b0;
    end
  end

  h_lane_idle :
  `FV_LANE_HELPER property (@(posedge i_clk) !checking || ((FLUSH || !flush_r) && (active_r || (
      (u_rd.u_pair_fifo.count_r == '0) && !u_rd.s2_valid_r && !u_rd.s1_valid_r &&
      (u_rd.rx_r == '0) && (u_rd.pf_credit_r == 3'd4)))));
  h_pair_fifo :
  `FV_LANE_HELPER property (@(posedge i_clk) !checking || (
      (u_rd.u_pair_fifo.count_r <= 3'd4) &&
      (u_rd.u_pair_fifo.valid_r == (u_rd.u_pair_fifo.count_r != '0)) &&
      (!u_rd.u_pair_fifo.ready_r || (u_rd.u_pair_fifo.count_r != 3'd4)) &&
      (!active_r || u_rd.u_pair_fifo.ready_r || (u_rd.u_pair_fifo.count_r == 3'd4)) &&
      (u_rd.u_pair_fifo.wr_ptr_r == 2'(u_rd.u_pair_fifo.rd_ptr_r + 2'(u_rd.u_pair_fifo.count_r))) &&
      !(u_rd.s1_valid_r && u_rd.s2_valid_r)));
  h_lane_path :
  `FV_LANE_HELPER property (@(posedge i_clk) !checking || !active_r || (&lane_parts[3:0]));
  h_lane_groups :
  `FV_LANE_HELPER property (@(posedge i_clk) !checking || !active_r || (&lane_parts[5:4]));
`endif

`ifdef FV_WORDS
  // ===========================================================================
  // Words of one watched beat along the read path
  // ===========================================================================
  // The watched beat (group, TX, beat) is any constant, so a proof for it
  // holds for every beat. Tracking one beat keeps the register file contents
  // out of the invariant. The registers have no reset and only hold their
  // value, because read_slang does not honour the anyconst attribute.
  logic [           7:0] watch_group;
  logic [      TX_W-1:0] watch_tx;
  logic [BEAT_LEN_W-1:0] watch_beat;

  always_ff @(posedge i_clk) begin
    watch_group <= watch_group;
    watch_tx    <= watch_tx;
    watch_beat  <= watch_beat;
  end

  function automatic logic watched(input meta_t meta, input logic half);
    return written_at(meta) && ({meta.col[3:0], meta.loop[4:1]} == watch_group) &&
        (meta.tx == watch_tx) && ({meta.loop[0], half, meta.rsub} == watch_beat);
  endfunction

  // Whole beat word of one lane of a transfer
  function automatic logic [LANE_W-1:0] lane_word(input meta_t meta, input logic half);
    return beat_word({burst_of({meta.col[3:0], meta.loop[4:1]}, meta.tx), meta.loop[0], half,
                      meta.rsub, 4'h0});
  endfunction

  function automatic logic lanes_ok(input meta_t meta, input logic [LANE_W-1:0] lane0,
                                    input logic [LANE_W-1:0] lane1);
    if (!written_at(meta)) return (lane0 == '0) && (lane1 == '0);
    return (!watched(meta, 1'b0) || (lane0 == lane_word(meta, 1'b0))) &&
        (!watched(meta, 1'b1) || (lane1 == lane_word(meta, 1'b1)));
  endfunction

  // Watched beat of each slot, from the bank and slices that hold it
  logic [SLOTS-1:0][LANE_W-1:0] slot_word;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_word
    assign slot_word[s] = {
      u_rd.u_rob.u_store.g_macros.g_bank[s/8].g_slice[1].u_tile.g_128x64.u_macro.mem_r[{3'(s), watch_beat}],
      u_rd.u_rob.u_store.g_macros.g_bank[s/8].g_slice[0].u_tile.g_128x64.u_macro.mem_r[{3'(s), watch_beat}]
    };
  end

  logic [2:0] word_parts;

  always_comb begin
    word_parts = '1;
    for (int s = 0; s < SLOTS; s++) begin
      if (live_r[s] && (slot_group[s] == watch_group) && (txof_r[s] == watch_tx) &&
          (arrived_r[s] > CNT_W'(watch_beat)) &&
          (slot_word[s] != beat_word({burst_r[s], watch_beat, 4'h0})))
        word_parts[0] = 1'b0;
    end
    if (u_rd.s1_valid_r && !u_rd.s1_zero_r && watched(s1_meta, 1'b0) &&
        (u_rd.rob_rd_data != lane_word(s1_meta, 1'b0)))
      word_parts[1] = 1'b0;
    if (u_rd.s2_valid_r && !u_rd.s2_zero_r &&
        ((watched(s2_meta, 1'b0) && (u_rd.s2_lane0_r != lane_word(s2_meta, 1'b0))) ||
         (watched(s2_meta, 1'b1) && (u_rd.rob_rd_data != lane_word(s2_meta, 1'b1)))))
      word_parts[1] = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if ((3'(k) < u_rd.u_pair_fifo.count_r) &&
          !lanes_ok(queue_meta[k], queue_lane0[k], queue_lane1[k]))
        word_parts[2] = 1'b0;
    end
  end

  h_words :
  assert property (@(posedge i_clk) !checking || !active_r || (&word_parts));
`endif

`ifdef FV_LANES
`ifndef FV_LANES_ASSUMED
  // Every lane transfer sits where the specification places it
  a_col_place :
  assert property (@(posedge i_clk) !checking || !col_take || !exp_live_r || (
      (col.col == exp_col_r) && (col.loop == exp_loop_r) && (col.rsub == exp_rsub_r) &&
      (col.ch == {exp_tx_r, exp_rx_r})));
  a_idle_after_last :
  assert property (@(posedge i_clk) !checking || !active_r || !rd_idle || flush_r || last_seen_r);
`endif
`endif

`ifdef FV_WORDS
  // Every sample of the watched beat is the one the specification places
  // there, and unwritten pairs read as zero
  a_col_data :
  assert property (@(posedge i_clk) !checking || !col_take || !exp_live_r || (
      (!watched(queue_meta[0], 1'b0) || (col.lane[0] == exp_lane0)) &&
      (!watched(queue_meta[0], 1'b1) || (col.lane[1] == exp_lane1)) &&
      (written_at(queue_meta[0]) || ((col.lane[0] == '0) && (col.lane[1] == '0)))));
`endif

`ifdef FV_DATA
  // Every lane sample is the beat the specification places there
  a_col_order :
  assert property (@(posedge i_clk) !checking || !col_take || !exp_live_r || (
      (col.col == exp_col_r) && (col.loop == exp_loop_r) && (col.rsub == exp_rsub_r) &&
      (col.ch == {exp_tx_r, exp_rx_r}) && (col.lane[0] == exp_lane0) && (col.lane[1] == exp_lane1)));
  c_lane_sample :
  cover property (@(posedge i_clk) checking && col_take && exp_live_r && (exp_tx_r == TX_W'(1)) &&
                  (exp_rx_r == RX_W'(NUM_RX - 1)));
  a_idle_after_last :
  assert property (@(posedge i_clk) !checking || !active_r || !rd_idle || flush_r || last_seen_r);
`endif
`endif

  logic unused_fv;
  assign unused_fv = ^{done_tag, done_err, map_buf};

endmodule
