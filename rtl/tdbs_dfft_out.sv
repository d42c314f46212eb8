// =============================================================================
// tdbs_dfft_out.sv : Doppler output rounding, order and queue
// =============================================================================

module tdbs_dfft_out
  import tdbs_pkg::*;
#(
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned DATA_W = 18,
    localparam int unsigned WORD_W = 4 * DATA_W
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_clear,
    input  logic                   i_start,
    input  logic     [  TAG_W-1:0] i_tag,
    input  logic     [LOG2N_W-1:0] i_nd_log,
    input  logic     [  DOP_W-1:0] i_nd_mask,
    input  logic     [   CH_W-1:0] i_channels,
    input  logic                   i_push,
    input  logic                   i_push_nxt,
    input  logic     [ WORD_W-1:0] i_y,
    input  logic     [  DOP_W-1:0] i_pos,
    output logic                   o_ready_nxt,
    output logic                   o_ready_later,
    output logic     [        2:0] o_sat,
    output logic                   o_dop_valid,
    input  logic                   i_dop_ready,
    output dop_smp_t               o_dop
);

  localparam int unsigned WIDE_W = DATA_W + 4;
  localparam int unsigned OUT_DEPTH = DEPTH;
  localparam int unsigned COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam logic signed [WIDE_W-1:0] ROUND_HALF = WIDE_W'(2);
  localparam logic [SAMPLE_W-1:0] SAMPLE_MAX = {1'b0, {(SAMPLE_W - 1) {1'b1}}};
  localparam logic [SAMPLE_W-1:0] SAMPLE_MIN = {1'b1, {(SAMPLE_W - 1) {1'b0}}};

  typedef logic signed [DATA_W-1:0] data_t;
  typedef data_t [1:0] cplx_t;
  typedef cplx_t [1:0] lanes_t;

  // ===========================================================================
  // Rounding and order
  // ===========================================================================
  lanes_t                    out_lanes;
  logic        [ CPLX_W-1:0] out_words   [2];
  logic        [        2:0] out_sat;
  logic        [  DOP_W-1:0] out_pos_r;
  logic        [        1:0] out_rsub_r;
  logic        [   CH_W-1:0] out_ch_r;
  logic        [  COL_W-1:0] out_col_r;
  dop_smp_t                  out_smp;
  logic                      fifo_rst_n;
  logic        [COUNT_W-1:0] fifo_count;
  logic                      fifo_ready;
  logic signed [ WIDE_W-1:0] out_rounded;

  assign out_lanes = lanes_t'(i_y);

  // sample = sat_16(rnd_2(a))
  always_comb begin
    out_sat     = '0;
    out_rounded = '0;
    for (int lane = 0; lane < 2; lane++) begin
      for (int part = 0; part < 2; part++) begin
        out_rounded = WIDE_W'($signed(out_lanes[lane][part])) + ROUND_HALF;
        out_rounded = out_rounded >>> 2;
        if (!(&out_rounded[WIDE_W-1:SAMPLE_W-1]) && |out_rounded[WIDE_W-1:SAMPLE_W-1]) begin
          out_words[lane][SAMPLE_W*part+:SAMPLE_W] = out_rounded[WIDE_W-1] ? SAMPLE_MIN : SAMPLE_MAX;
          if (i_push) begin
            out_sat = out_sat + 1'b1;
          end
        end else begin
          out_words[lane][SAMPLE_W*part+:SAMPLE_W] = out_rounded[SAMPLE_W-1:0];
        end
      end
    end

    out_smp       = '0;
    out_smp.tag   = i_tag;
    out_smp.col   = out_col_r;
    out_smp.dop   = DOP_W'(bit_reverse(BIN_W'(out_pos_r), i_nd_log));
    out_smp.rsub  = out_rsub_r;
    out_smp.ch    = out_ch_r;
    out_smp.first = out_pos_r == '0 && out_rsub_r == '0 && out_ch_r == '0;
    out_smp.last  = out_pos_r == i_nd_mask && out_rsub_r == 2'd3 && out_ch_r == i_channels - 1'b1;
    out_smp.lane  = {out_words[1], out_words[0]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      out_pos_r  <= '0;
      out_rsub_r <= '0;
      out_ch_r   <= '0;
      out_col_r  <= '0;
    end else if (i_push) begin
      if (out_ch_r == i_channels - 1'b1) begin
        out_ch_r   <= '0;
        out_rsub_r <= out_rsub_r + 1'b1;
        if (out_rsub_r == 2'd3) begin
          out_pos_r <= (out_pos_r == i_nd_mask) ? '0 : out_pos_r + 1'b1;
          if (out_pos_r == i_nd_mask) begin
            out_col_r <= out_col_r + 1'b1;
          end
        end
      end else begin
        out_ch_r <= out_ch_r + 1'b1;
      end
    end
  end

  assign fifo_rst_n = i_rst_n && !i_clear;

  // Room for a push in the next cycle, and in the cycle after it when the
  // advance of the next cycle pushes as well
  logic [COUNT_W-1:0] fifo_count_nxt;
  logic [  COUNT_W:0] fifo_count_later;

  always_comb begin
    fifo_count_nxt = fifo_count;
    if (i_push && fifo_ready) begin
      fifo_count_nxt = fifo_count_nxt + 1'b1;
    end
    if (o_dop_valid && i_dop_ready) begin
      fifo_count_nxt = fifo_count_nxt - 1'b1;
    end
    o_ready_nxt = !i_clear && fifo_count_nxt != COUNT_W'(OUT_DEPTH);
  end

  // A block of its own, because i_push_nxt depends on o_ready_nxt and one
  // block would look like a loop to Verilator
  always_comb begin
    fifo_count_later = (COUNT_W + 1)'(fifo_count_nxt) + (COUNT_W + 1)'(i_push_nxt);
    o_ready_later    = !i_clear && fifo_count_later < (COUNT_W + 1)'(OUT_DEPTH);
  end

  tdbs_fifo #(
      .WIDTH($bits(dop_smp_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(fifo_rst_n),
      .i_valid(i_push),
      .o_ready(fifo_ready),
      .i_data (out_smp),
      .o_valid(o_dop_valid),
      .i_ready(i_dop_ready),
      .o_data (o_dop),
      .o_count(fifo_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || i_start) begin
      o_sat <= '0;
    end else begin
      o_sat <= out_sat;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> fifo_ready);

  a_output_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_push |-> (i_pos & i_nd_mask) == out_pos_r);

  a_fifo_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fifo_count) <= OUT_DEPTH);

  a_ready_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> fifo_ready == $past(
      o_ready_nxt
  ));
`endif

endmodule
