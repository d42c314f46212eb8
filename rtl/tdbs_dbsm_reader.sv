// =============================================================================
// tdbs_dbsm_reader.sv : cell-map reader for pass 2
// =============================================================================

module tdbs_dbsm_reader
  import tdbs_pkg::*;
  import tdbs_dbsm_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_start,
    input  logic      [AXI_ADDR_W-1:0] i_base,
    input  logic      [   LOG2N_W-1:0] i_log2_nr,
    input  logic      [   LOG2N_W-1:0] i_log2_nd,
    output logic                       o_ar_valid,
    input  logic                       i_ar_ready,
    output dma_ar_t                    o_ar,
    input  logic                       i_r_valid,
    input  dma_r_t                     i_r,
    output logic                       o_cell_valid,
    input  logic                       i_cell_ready,
    output map_cell_t                  o_cell,
    output logic                       o_err,
    output logic                       o_busy
);

  localparam int FIFO_DEPTH = 64;
  localparam int FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int BURST_W = 12;
  localparam int CELLS_PER_BEAT = AXI_DATA_W / 32;
  localparam logic [FIFO_CNT_W-1:0] BURST_BEATS_CNT = FIFO_CNT_W'(BURST_BEATS);
  localparam logic [FIFO_CNT_W:0] FIFO_LIMIT = (FIFO_CNT_W + 1)'(FIFO_DEPTH - BURST_BEATS);

  // ===========================================================================
  // Address requests
  // ===========================================================================
  logic                  ar_valid_r;
  logic                  ar_valid_nxt;
  logic [AXI_ADDR_W-1:0] ar_addr_r;
  logic [AXI_ADDR_W-1:0] ar_addr_nxt;
  logic [   BURST_W-1:0] bursts_left_r;
  logic [   BURST_W-1:0] bursts_left_nxt;
  logic [FIFO_CNT_W-1:0] outstanding_r;
  logic [FIFO_CNT_W-1:0] outstanding_nxt;
  logic                  err_r;
  logic                  err_nxt;

  logic [FIFO_CNT_W-1:0] fifo_count;
  logic                  raise_ar;
  logic [  FIFO_CNT_W:0] committed;

  always_comb begin
    committed = (FIFO_CNT_W + 1)'(fifo_count) + (FIFO_CNT_W + 1)'(outstanding_r);
    raise_ar = !i_flush && !ar_valid_r && bursts_left_r != '0 && committed <= FIFO_LIMIT;

    ar_valid_nxt = ar_valid_r;
    ar_addr_nxt = ar_addr_r;
    bursts_left_nxt = bursts_left_r;
    outstanding_nxt = outstanding_r;
    err_nxt = err_r;

    if (i_start) begin
      ar_addr_nxt = i_base;
      // N_r * N_d / 64 bursts of 16 beats
      bursts_left_nxt = BURST_W'(1) << (i_log2_nr + i_log2_nd - 4'd6);
      err_nxt = 1'b0;
    end

    if (raise_ar) begin
      ar_valid_nxt = 1'b1;
      bursts_left_nxt = bursts_left_r - 1'b1;
    end else if (ar_valid_r && i_ar_ready) begin
      ar_valid_nxt = 1'b0;
      ar_addr_nxt  = ar_addr_r + AXI_ADDR_W'(BURST_BEATS * 16);
    end

    // A raised AR is held through a flush until taken. Its beats stay
    // reserved and are dropped as they return.
    if (i_flush) begin
      bursts_left_nxt = '0;
    end

    // beats are reserved when AR is raised
    if (raise_ar) begin
      outstanding_nxt = outstanding_nxt + BURST_BEATS_CNT;
    end
    if (i_r_valid) begin
      outstanding_nxt = outstanding_nxt - 1'b1;
      err_nxt = err_nxt || i_r.err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r    <= 1'b0;
      bursts_left_r <= '0;
      outstanding_r <= '0;
      err_r         <= 1'b0;
    end else begin
      ar_valid_r    <= ar_valid_nxt;
      bursts_left_r <= bursts_left_nxt;
      outstanding_r <= outstanding_nxt;
      err_r         <= err_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ar_addr_r <= ar_addr_nxt;
  end

  assign o_ar_valid = ar_valid_r;
  assign o_ar.addr = ar_addr_r;
  assign o_ar.len = BEAT_LEN_W'(BURST_BEATS - 1);
  assign o_ar.slot = '0;
  assign o_err = err_r;

  // ===========================================================================
  // Beat buffer
  // ===========================================================================
  logic                  fifo_in_ready;
  logic                  fifo_out_valid;
  logic                  fifo_out_ready;
  logic [AXI_DATA_W-1:0] fifo_out_data;

  tdbs_fifo_ram #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(FIFO_DEPTH)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_r_valid && !i_flush),
      .o_ready(fifo_in_ready),
      .i_data (i_r.data),
      .o_valid(fifo_out_valid),
      .i_ready(fifo_out_ready),
      .o_data (fifo_out_data),
      .o_count(fifo_count)
  );

  // ===========================================================================
  // Cell unpacking
  // ===========================================================================
  logic                  beat_valid_r;
  logic                  beat_valid_nxt;
  logic [AXI_DATA_W-1:0] beat_r;
  logic [AXI_DATA_W-1:0] beat_nxt;
  logic [           1:0] lane_r;
  logic [           1:0] lane_nxt;
  logic [     BIN_W-1:0] row_r;
  logic [     BIN_W-1:0] row_nxt;
  logic [     DOP_W-1:0] dop_r;
  logic [     DOP_W-1:0] dop_nxt;
  logic [   LOG2N_W-1:0] log2_nr_r;
  logic [   LOG2N_W-1:0] log2_nd_r;

  logic                  take_cell;
  logic                  row_last;
  logic                  frame_last;
  logic [     BIN_W-1:0] last_row;
  logic [     DOP_W-1:0] last_dop;

  always_comb begin
    last_row   = BIN_W'((BIN_W + 1)'(1) << log2_nr_r) - 1'b1;
    last_dop   = DOP_W'((DOP_W + 1)'(1) << log2_nd_r) - 1'b1;
    row_last   = dop_r == last_dop;
    frame_last = row_last && row_r == last_row;
  end

  always_comb begin
    take_cell = beat_valid_r && i_cell_ready;

    fifo_out_ready = i_flush || !beat_valid_r || (take_cell && lane_r == 2'(CELLS_PER_BEAT - 1));

    beat_valid_nxt = beat_valid_r;
    beat_nxt = beat_r;
    lane_nxt = lane_r;
    row_nxt = row_r;
    dop_nxt = dop_r;

    if (take_cell) begin
      lane_nxt = lane_r + 1'b1;
      dop_nxt  = row_last ? '0 : dop_r + 1'b1;
      if (row_last) begin
        row_nxt = row_r + 1'b1;
      end
      if (lane_r == 2'(CELLS_PER_BEAT - 1)) begin
        beat_valid_nxt = 1'b0;
      end
    end
    if (fifo_out_ready) begin
      beat_valid_nxt = fifo_out_valid;
      beat_nxt = fifo_out_data;
    end

    if (i_start) begin
      lane_nxt = '0;
      row_nxt  = '0;
      dop_nxt  = '0;
    end
    if (i_flush) begin
      beat_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      lane_r       <= '0;
      row_r        <= '0;
      dop_r        <= '0;
      log2_nr_r    <= LOG2N_W'(7);
      log2_nd_r    <= LOG2N_W'(5);
    end else begin
      beat_valid_r <= beat_valid_nxt;
      lane_r       <= lane_nxt;
      row_r        <= row_nxt;
      dop_r        <= dop_nxt;
      if (i_start) begin
        log2_nr_r <= i_log2_nr;
        log2_nd_r <= i_log2_nd;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    beat_r <= beat_nxt;
  end

  assign o_cell_valid = beat_valid_r && !i_flush;
  assign o_cell.range_bin = row_r;
  assign o_cell.dop = dop_r;
  assign o_cell.word = cell_t'(beat_r[32*lane_r+:32]);
  assign o_cell.row_last = row_last;
  assign o_cell.frame_last = frame_last;

  logic unused_r;
  assign unused_r = ^{i_r.slot, i_r.last};

  assign o_busy = ar_valid_r || outstanding_r != '0 || fifo_count != '0 || beat_valid_r ||
      bursts_left_r != '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_beat_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid && !i_flush |-> fifo_in_ready);

  a_no_unexpected_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> outstanding_r != '0);

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
      o_ar
  ));

  a_no_ar_in_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush && !o_ar_valid |=> !o_ar_valid);

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);
`endif

endmodule
