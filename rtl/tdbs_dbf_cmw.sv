// =============================================================================
// tdbs_dbf_cmw.sv : cell-map write client
// =============================================================================

module tdbs_dbf_cmw
  import tdbs_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_flush,
    input  logic                     i_start,
    input  logic    [AXI_ADDR_W-1:0] i_base,
    input  logic                     i_cell_valid,
    input  cell_t                    i_cell,
    output logic                     o_room_nxt,
    output logic                     o_aw_valid,
    input  logic                     i_aw_ready,
    output dma_aw_t                  o_aw,
    output logic                     o_w_valid,
    input  logic                     i_w_ready,
    output dma_w_t                   o_w,
    input  logic                     i_b_valid,
    input  logic    [           1:0] i_b_resp,
    output logic                     o_err,
    output logic                     o_idle
);

  localparam int CELL_W = $bits(cell_t);
  localparam int CELLS_PER_BEAT = AXI_DATA_W / CELL_W;
  localparam int PACK_W = $clog2(CELLS_PER_BEAT);
  localparam int OUT_W = $clog2(2 * MAX_OUTSTANDING + 1);
  localparam int DEPTH = 2 * BURST_BEATS;
  localparam int PTR_W = $clog2(DEPTH);
  localparam int CNT_W = PTR_W + 1;
  localparam int BURST_IDX_W = 11;
  localparam int BURST_BYTES_LOG2 = 8;
  localparam int ROOM_LIMIT = DEPTH - 2;
  localparam logic [CNT_W-1:0] BURST = CNT_W'(BURST_BEATS);

  // ===========================================================================
  // Beat packing
  // ===========================================================================
  logic [AXI_DATA_W-CELL_W-1:0] pack_r;
  logic [           PACK_W-1:0] pack_count_r;
  logic                         push;

  assign push = i_cell_valid && pack_count_r == PACK_W'(CELLS_PER_BEAT - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_start) begin
      pack_count_r <= '0;
    end else if (i_cell_valid) begin
      pack_count_r <= pack_count_r + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cell_valid) begin
      case (pack_count_r)
        2'd0:    pack_r[0+:CELL_W] <= i_cell;
        2'd1:    pack_r[CELL_W+:CELL_W] <= i_cell;
        2'd2:    pack_r[2*CELL_W+:CELL_W] <= i_cell;
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Beat buffer
  // ===========================================================================
  logic [ AXI_DATA_W-1:0] mem_r         [DEPTH];
  logic [      PTR_W-1:0] wr_ptr_r;
  logic [      PTR_W-1:0] rd_ptr_r;
  logic [      CNT_W-1:0] count_r;
  logic [      CNT_W-1:0] count_nxt;
  logic [      CNT_W-1:0] unclaimed_r;
  logic [      CNT_W-1:0] owed_r;
  logic [ BEAT_LEN_W-1:0] beat_r;
  logic [      OUT_W-1:0] outstanding_r;
  logic [BURST_IDX_W-1:0] burst_r;
  logic [ AXI_ADDR_W-1:0] base_r;
  logic                   aw_valid_r;
  logic [ AXI_ADDR_W-1:0] aw_addr_r;
  logic                   err_r;
  logic                   aw_fire;
  logic                   w_fire;
  logic                   raise;
  logic                   clear_buffer;
  logic [ AXI_DATA_W-1:0] push_data;

  assign push_data    = {i_cell, pack_r};
  assign aw_fire      = aw_valid_r && i_aw_ready;
  assign w_fire       = o_w_valid && i_w_ready;
  assign raise        = !i_flush && (!aw_valid_r || aw_fire) && unclaimed_r >= BURST;

  // A flushed buffer keeps the beats it owes, so it empties only once every
  // granted burst has gone out.
  assign clear_buffer = i_flush && owed_r == '0 && !aw_valid_r;
  assign count_nxt    = clear_buffer ? '0 : count_r + CNT_W'(push) - CNT_W'(w_fire);

  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= push_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear_buffer) begin
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
      count_r     <= '0;
      unclaimed_r <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (w_fire) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r     <= count_nxt;
      unclaimed_r <= unclaimed_r + CNT_W'(push) - (raise ? BURST : '0);
    end
  end

  // ===========================================================================
  // Address and bursts
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r    <= 1'b0;
      owed_r        <= '0;
      beat_r        <= '0;
      outstanding_r <= '0;
      burst_r       <= '0;
      err_r         <= 1'b0;
    end else begin
      if (raise) begin
        aw_valid_r <= 1'b1;
      end else if (aw_fire) begin
        aw_valid_r <= 1'b0;
      end
      owed_r        <= owed_r + (aw_fire ? BURST : '0) - CNT_W'(w_fire);
      outstanding_r <= outstanding_r + OUT_W'(aw_fire) - OUT_W'(i_b_valid);
      if (w_fire) begin
        beat_r <= beat_r + 1'b1;
      end
      if (i_start) begin
        burst_r <= '0;
        err_r   <= 1'b0;
      end else begin
        if (raise) begin
          burst_r <= burst_r + 1'b1;
        end
        if (i_b_valid && i_b_resp != RESP_OKAY) begin
          err_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      base_r <= i_base;
    end
    if (raise) begin
      aw_addr_r <= base_r + (AXI_ADDR_W'(burst_r) << BURST_BYTES_LOG2);
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  // Strobes are fixed when a beat is first offered, so a flush that begins
  // while the beat waits leaves it unchanged. They see the flush a cycle late,
  // so no input reaches o_w without a register.
  logic w_wait_r;
  logic flush_r;
  logic strb_off;
  logic strb_off_r;

  assign strb_off = w_wait_r ? strb_off_r : flush_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_wait_r   <= 1'b0;
      flush_r    <= 1'b0;
      strb_off_r <= 1'b0;
    end else begin
      w_wait_r   <= o_w_valid && !i_w_ready;
      flush_r    <= i_flush;
      strb_off_r <= strb_off;
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw.addr = aw_addr_r;
  assign o_aw.len = BEAT_LEN_W'(BURST_BEATS - 1);
  assign o_w_valid = owed_r != '0;
  assign o_w.data = mem_r[rd_ptr_r];
  assign o_w.strb = strb_off ? '0 : '1;
  assign o_w.last = beat_r == BEAT_LEN_W'(BURST_BEATS - 1);
  assign o_room_nxt = count_nxt < CNT_W'(ROOM_LIMIT);
  assign o_err = err_r;
  assign o_idle     = !aw_valid_r && owed_r == '0 && outstanding_r == '0 && count_r == '0 &&
      pack_count_r == '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r < CNT_W'(DEPTH));

  a_owed_buffered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_w_valid |-> count_r != '0);

  a_claimed_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) unclaimed_r <= count_r);

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw
  ));

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ));

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> outstanding_r != '0);

  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   outstanding_r <= OUT_W'(2 * MAX_OUTSTANDING));

  // Beats of a flushed frame
  logic stale_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= 1'b0;
    end else begin
      stale_r <= (stale_r || i_flush) && !clear_buffer;
    end
  end

  a_flush_held_to_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && !o_idle |=> i_flush);

  a_stale_gone_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_flush |-> !stale_r);

  a_stale_strobes_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_w_valid && stale_r && !w_wait_r |-> o_w.strb == '0);

  a_start_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> o_idle);
`endif

endmodule
