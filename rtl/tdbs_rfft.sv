// =============================================================================
// tdbs_rfft.sv : range window and radix-2^2 SDF FFT
// =============================================================================

module tdbs_rfft
  import tdbs_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  ctx_t    [NUM_CTX-1:0] i_ctx,
    input  logic                  i_soft_reset,
    input  logic                  i_tbl_wr_valid,
    input  tbl_wr_t               i_tbl_wr,
    input  logic                  i_tbl_refresh_valid,
    input  logic                  i_tbl_refresh_bank,
    output logic                  o_tbl_refresh_busy,
    input  logic                  i_smp_valid,
    output logic                  o_smp_ready,
    input  smp_t                  i_smp,
    output logic                  o_bin_valid,
    input  logic                  i_bin_ready,
    output rbin_t                 o_bin,
    output logic                  o_sat_valid,
    output logic    [  TAG_W-1:0] o_sat_tag,
    output logic    [       15:0] o_sat_count
);

  localparam int unsigned DATA_W = 18;
  localparam int unsigned SAT_W = 6;
  localparam int unsigned BLK_W = 3;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned SMP_W = $bits(smp_t);
  localparam int unsigned BIN_ENTRY_W = $bits(rbin_t) + COUNT_W;
  localparam int unsigned META_W = TAG_W + LOOP_W + TX_W + RX_W;
  localparam int unsigned TOKEN_W = $bits(tok_e) + TAG_W + LOOP_W + TX_W + NS_W + 1 + BLK_W;

  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic core_rst_n;

  assign core_rst_n = i_rst_n && !i_soft_reset;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic [LOG2N_W-1:0] log2_size(input logic [NS_W-1:0] n_samples);
    if (n_samples <= NS_W'(128)) return LOG2N_W'(7);
    if (n_samples <= NS_W'(256)) return LOG2N_W'(8);
    return LOG2N_W'(9);
  endfunction

  function automatic logic [COUNT_W-1:0] count_add(input logic [COUNT_W-1:0] count,
                                                   input logic [SAT_W-1:0] events);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(events);
    return sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];
  endfunction

  // ===========================================================================
  // Input skid and token queue
  // ===========================================================================
  logic skid_ready;
  logic in_valid;
  logic in_ready;
  smp_t in_smp;
  logic in_token;

  tdbs_skid #(
      .WIDTH(SMP_W)
  ) u_in_skid (
      .i_clk  (i_clk),
      .i_rst_n(core_rst_n),
      .i_valid(i_smp_valid && !i_soft_reset),
      .o_ready(skid_ready),
      .i_data (i_smp),
      .o_valid(in_valid),
      .i_ready(in_ready),
      .o_data (in_smp)
  );

  // A soft reset consumes and discards from its second cycle to the cycle
  // after it. The ready is registered so no input reaches it combinationally.
  logic soft_reset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_reset_r <= 1'b0;
    end else begin
      soft_reset_r <= i_soft_reset;
    end
  end

  assign o_smp_ready = skid_ready || soft_reset_r;
  assign in_token    = in_smp.kind != TOK_DATA;

  logic                             tok_push;
  logic                             tok_ready;
  logic                             tok_valid;
  logic                             tok_pop;
  logic [              TOKEN_W-1:0] tok_wdata;
  logic [              TOKEN_W-1:0] tok_rdata;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] tok_count;
  tok_e                             tok_kind;
  logic [                TAG_W-1:0] tok_tag;
  logic [               LOOP_W-1:0] tok_loop;
  logic [                 TX_W-1:0] tok_tx;
  logic [                 NS_W-1:0] tok_run;
  logic                             tok_drop;
  logic [                BLK_W-1:0] tok_snap;

  logic [                BLK_W-1:0] in_blocks_r;
  logic [                BLK_W-1:0] out_blocks_r;

  assign tok_push = in_valid && in_token && tok_ready;
  assign tok_wdata = {
    in_smp.kind, in_smp.tag, in_smp.loop, in_smp.tx, in_smp.index, in_smp.drop, in_blocks_r
  };
  assign {tok_kind, tok_tag, tok_loop, tok_tx, tok_run, tok_drop, tok_snap} = tok_rdata;

  tdbs_fifo #(
      .WIDTH(TOKEN_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_token_queue (
      .i_clk  (i_clk),
      .i_rst_n(core_rst_n),
      .i_valid(tok_push),
      .o_ready(tok_ready),
      .i_data (tok_wdata),
      .o_valid(tok_valid),
      .i_ready(tok_pop),
      .o_data (tok_rdata),
      .o_count(tok_count)
  );

  // ===========================================================================
  // Tick
  // ===========================================================================
  logic out_ready;
  logic tok_go;
  logic tick;

  // a token leaves once every transform that entered before it has left
  assign tok_go  = tok_valid && tok_snap == out_blocks_r && out_ready;
  assign tok_pop = tok_go;
  assign tick    = out_ready && !tok_go;

  // ===========================================================================
  // Front end: block entry, padding, window read
  // ===========================================================================
  logic                   blk_active_r;
  logic                   blk_active_nxt;
  logic                   pad_r;
  logic                   pad_nxt;
  logic [      BIN_W-1:0] pos_r;
  logic [      BIN_W-1:0] pos_nxt;
  logic                   bank_r;
  logic                   bank_nxt;
  logic [    LOG2N_W-1:0] sdf_log2_r;
  logic [    LOG2N_W-1:0] sdf_log2_nxt;
  logic [RFFT_STAGES-1:0] sdf_scale_r;
  logic [RFFT_STAGES-1:0] sdf_scale_nxt;
  logic [      BLK_W-1:0] in_blocks_nxt;

  logic [       NS_W-1:0] in_samples;
  logic [RFFT_STAGES-1:0] in_scale;
  logic                   in_bank;
  logic [    LOG2N_W-1:0] in_log2;
  logic                   sdf_empty;
  logic                   cfg_ok;
  logic                   meta_ready;
  logic                   data_ok;
  logic                   data_take;
  logic                   first;
  logic                   load_cfg;
  logic [      BIN_W-1:0] last_pos;

  logic                   f0_valid_r;
  logic                   f0_pad_r;
  logic [     CPLX_W-1:0] f0_x_r;
  logic [      BIN_W-1:0] f0_index_r;
  logic                   f0_bank_r;
  logic                   f0_valid_nxt;
  logic                   f0_pad_nxt;

  logic                   win_rd_en;
  logic                   win_rd_bank;
  logic [      BIN_W-1:0] win_rd_index;
  logic [   SAMPLE_W-1:0] win_data;

  always_comb begin
    in_samples = i_ctx[in_smp.tag].cfg.n_samples;
    in_scale   = i_ctx[in_smp.tag].cfg.rfft_scale;
    in_bank    = i_ctx[in_smp.tag].rwin_bank;
    in_log2    = log2_size(in_samples);
    sdf_empty  = in_blocks_r == out_blocks_r;
    // A new size or scaling waits until every earlier transform has left,
    // because the stage roles depend on the size
    cfg_ok     = sdf_empty || (in_log2 == sdf_log2_r && in_scale == sdf_scale_r);
    first      = !blk_active_r;
    data_ok    = tick && !pad_r && (blk_active_r || (meta_ready && cfg_ok));
    in_ready   = in_token ? tok_ready : data_ok;
    data_take  = in_valid && !in_token && data_ok;
    load_cfg   = data_take && first && sdf_empty;
  end

  always_comb begin
    blk_active_nxt = blk_active_r;
    pad_nxt        = pad_r;
    pos_nxt        = pos_r;
    bank_nxt       = bank_r;
    sdf_log2_nxt   = sdf_log2_r;
    sdf_scale_nxt  = sdf_scale_r;
    in_blocks_nxt  = in_blocks_r;
    f0_valid_nxt   = f0_valid_r;
    f0_pad_nxt     = f0_pad_r;

    if (load_cfg) begin
      sdf_log2_nxt  = in_log2;
      sdf_scale_nxt = in_scale;
    end
    last_pos = BIN_W'((1 << sdf_log2_nxt) - 1);

    if (tick) begin
      f0_valid_nxt = 1'b0;
      f0_pad_nxt   = 1'b0;
      if (pad_r) begin
        f0_valid_nxt = 1'b1;
        f0_pad_nxt   = 1'b1;
        pos_nxt      = pos_r + 1'b1;
        if (pos_r == last_pos) begin
          pad_nxt        = 1'b0;
          blk_active_nxt = 1'b0;
          pos_nxt        = '0;
        end
      end else if (data_take) begin
        f0_valid_nxt = 1'b1;
        pos_nxt      = pos_r + 1'b1;
        if (first) begin
          blk_active_nxt = 1'b1;
          bank_nxt       = in_bank;
          in_blocks_nxt  = in_blocks_r + 1'b1;
        end
        if (in_smp.last) begin
          if (pos_r == last_pos) begin
            blk_active_nxt = 1'b0;
            pos_nxt        = '0;
          end else begin
            pad_nxt = 1'b1;
          end
        end
      end
    end

    // window word of the sample that F0 holds next
    if (tick) begin
      win_rd_en    = data_take;
      win_rd_bank  = bank_nxt;
      win_rd_index = pos_r;
    end else begin
      win_rd_en    = f0_valid_r && !f0_pad_r;
      win_rd_bank  = f0_bank_r;
      win_rd_index = f0_index_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_reset) begin
      blk_active_r <= 1'b0;
      pad_r        <= 1'b0;
      pos_r        <= '0;
      bank_r       <= 1'b0;
      sdf_log2_r   <= LOG2N_W'(9);
      sdf_scale_r  <= '0;
      in_blocks_r  <= '0;
      f0_valid_r   <= 1'b0;
      f0_pad_r     <= 1'b0;
    end else begin
      blk_active_r <= blk_active_nxt;
      pad_r        <= pad_nxt;
      pos_r        <= pos_nxt;
      bank_r       <= bank_nxt;
      sdf_log2_r   <= sdf_log2_nxt;
      sdf_scale_r  <= sdf_scale_nxt;
      in_blocks_r  <= in_blocks_nxt;
      f0_valid_r   <= f0_valid_nxt;
      f0_pad_r     <= f0_pad_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tick) begin
      f0_x_r     <= in_smp.sample;
      f0_index_r <= pos_r;
      f0_bank_r  <= bank_nxt;
    end
  end

  tdbs_rfft_window u_window (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tbl_wr_valid (i_tbl_wr_valid),
      .i_tbl_wr       (i_tbl_wr),
      .i_refresh_valid(i_tbl_refresh_valid),
      .i_refresh_bank (i_tbl_refresh_bank),
      .o_refresh_busy (o_tbl_refresh_busy),
      .i_rd_en        (win_rd_en),
      .i_rd_bank      (win_rd_bank),
      .i_rd_index     (win_rd_index),
      .o_rd_data      (win_data)
  );

  // ===========================================================================
  // Window multiply, SDF stages and output rounding
  // ===========================================================================
  logic              fin_valid_r;
  logic [CPLX_W-1:0] fin_sample_r;
  logic [ SAT_W-1:0] fin_sat_r;

  tdbs_rfft_path #(
      .DATA_W(DATA_W),
      .SAT_W (SAT_W)
  ) u_path (
      .i_clk   (i_clk),
      .i_rst_n (core_rst_n),
      .i_tick  (tick),
      .i_clear (load_cfg),
      .i_log2  (sdf_log2_r),
      .i_scale (sdf_scale_r),
      .i_valid (f0_valid_r),
      .i_pad   (f0_pad_r),
      .i_x     (f0_x_r),
      .i_window(win_data),
      .o_valid (fin_valid_r),
      .o_sample(fin_sample_r),
      .o_sat   (fin_sat_r)
  );

  // ===========================================================================
  // Block descriptors
  // ===========================================================================
  logic                             meta_push;
  logic                             meta_valid;
  logic                             meta_pop;
  logic [               META_W-1:0] meta_rdata;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] meta_count;
  logic [                TAG_W-1:0] meta_tag;
  logic [               LOOP_W-1:0] meta_loop;
  logic [                 TX_W-1:0] meta_tx;
  logic [                 RX_W-1:0] meta_rx;

  assign meta_push = tick && data_take && first;
  assign {meta_tag, meta_loop, meta_tx, meta_rx} = meta_rdata;

  tdbs_fifo #(
      .WIDTH(META_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_meta_queue (
      .i_clk  (i_clk),
      .i_rst_n(core_rst_n),
      .i_valid(meta_push),
      .o_ready(meta_ready),
      .i_data ({in_smp.tag, in_smp.loop, in_smp.tx, in_smp.rx}),
      .o_valid(meta_valid),
      .i_ready(meta_pop),
      .o_data (meta_rdata),
      .o_count(meta_count)
  );

  // ===========================================================================
  // Output queue
  // ===========================================================================
  logic  [                BIN_W-1:0] opos_r;
  logic  [                BIN_W-1:0] opos_last;
  logic                              data_push;
  logic                              bin_last;
  logic  [              COUNT_W-1:0] sat_acc_r [NUM_CTX];
  logic  [              COUNT_W-1:0] tok_sat;
  rbin_t                             push_bin;
  logic  [          BIN_ENTRY_W-1:0] out_wdata;
  logic  [          BIN_ENTRY_W-1:0] out_rdata;
  logic  [$clog2(QUEUE_DEPTH+1)-1:0] out_count;
  rbin_t                             head_bin;
  logic  [              COUNT_W-1:0] head_sat;

  assign opos_last = BIN_W'((1 << sdf_log2_r) - 1);
  assign data_push = tick && fin_valid_r;
  assign bin_last  = opos_r == opos_last;
  assign meta_pop  = data_push && bin_last;

  always_comb begin
    push_bin = '0;
    tok_sat  = '0;
    if (tok_go) begin
      push_bin.kind = tok_kind;
      push_bin.tag  = tok_tag;
      push_bin.loop = tok_loop;
      push_bin.tx   = tok_tx;
      push_bin.drop = tok_drop;
      // a MISSING run stays one token, its position count in sample[9:0]
      if (tok_kind == TOK_MISSING) begin
        push_bin.sample = CPLX_W'(tok_run);
      end
      if (tok_kind == TOK_FRAME_END) begin
        tok_sat = sat_acc_r[tok_tag];
      end
    end else begin
      push_bin.kind   = TOK_DATA;
      push_bin.tag    = meta_tag;
      push_bin.loop   = meta_loop;
      push_bin.tx     = meta_tx;
      push_bin.rx     = meta_rx;
      push_bin.bin    = bit_reverse(opos_r, sdf_log2_r);
      push_bin.last   = bin_last;
      push_bin.sample = fin_sample_r;
    end
    out_wdata = {push_bin, tok_sat};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_reset) begin
      opos_r       <= '0;
      out_blocks_r <= '0;
      for (int t = 0; t < NUM_CTX; t++) begin
        sat_acc_r[t] <= '0;
      end
    end else begin
      if (data_push) begin
        opos_r <= bin_last ? '0 : opos_r + 1'b1;
        if (bin_last) begin
          out_blocks_r <= out_blocks_r + 1'b1;
        end
        sat_acc_r[meta_tag] <= count_add(sat_acc_r[meta_tag], fin_sat_r);
      end
      if (tok_go && tok_kind == TOK_FRAME_END) begin
        sat_acc_r[tok_tag] <= '0;
      end
    end
  end

  tdbs_fifo #(
      .WIDTH(BIN_ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_out_queue (
      .i_clk  (i_clk),
      .i_rst_n(core_rst_n),
      .i_valid(data_push || tok_go),
      .o_ready(out_ready),
      .i_data (out_wdata),
      .o_valid(o_bin_valid),
      .i_ready(i_bin_ready),
      .o_data (out_rdata),
      .o_count(out_count)
  );

  assign {head_bin, head_sat} = out_rdata;
  assign o_bin = head_bin;

  // ===========================================================================
  // Saturation report
  // ===========================================================================
  logic               sat_valid_r;
  logic [  TAG_W-1:0] sat_tag_r;
  logic [COUNT_W-1:0] sat_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_soft_reset) begin
      sat_valid_r <= 1'b0;
    end else begin
      sat_valid_r <= o_bin_valid && i_bin_ready && head_bin.kind == TOK_FRAME_END;
    end
  end

  always_ff @(posedge i_clk) begin
    sat_tag_r   <= head_bin.tag;
    sat_count_r <= head_sat;
  end

  assign o_sat_valid = sat_valid_r;
  assign o_sat_tag   = sat_tag_r;
  assign o_sat_count = sat_count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [$clog2(QUEUE_DEPTH+1)-1:0] unused_counts;

  assign unused_counts = tok_count ^ meta_count ^ out_count;

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
                   o_bin_valid && !i_bin_ready |=> o_bin_valid && $stable(
      o_bin
  ));

  a_index_in_order :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
                   data_take |-> in_smp.index == NS_W'(pos_r));

  a_last_within_size :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
                   data_take && pos_r == last_pos |-> in_smp.last);

  a_meta_for_output :
  assert property (@(posedge i_clk) disable iff (!core_rst_n) data_push |-> meta_valid);

  a_one_push :
  assert property (@(posedge i_clk) disable iff (!core_rst_n) !(data_push && tok_go));

  a_run_count :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
                   tok_push && in_smp.kind == TOK_MISSING |-> in_smp.index != '0);

  // a run leaves with its count and nothing else in the sample
  a_run_count_out :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
                   o_bin_valid && o_bin.kind == TOK_MISSING |->
                   o_bin.sample[NS_W-1:0] != '0 && o_bin.sample[CPLX_W-1:NS_W] == '0);

  // at most QUEUE_DEPTH transforms in flight, so the 3-bit counts never alias
  a_blocks_bound :
  assert property (@(posedge i_clk) disable iff (!core_rst_n)
                   BLK_W'(in_blocks_r - out_blocks_r) <= BLK_W'(QUEUE_DEPTH));
`endif

endmodule
