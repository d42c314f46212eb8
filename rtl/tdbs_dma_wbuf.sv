// =============================================================================
// tdbs_dma_wbuf.sv : buffered write client for the dma's own writers
// =============================================================================

module tdbs_dma_wbuf
  import tdbs_pkg::*;
#(
    parameter int DEPTH = 32
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_flush,
    // Beats, grouped into bursts by i_last
    input  logic                     i_valid,
    output logic                     o_ready,
    input  logic    [AXI_ADDR_W-1:0] i_addr,
    input  logic    [AXI_DATA_W-1:0] i_data,
    input  logic    [AXI_STRB_W-1:0] i_strb,
    input  logic                     i_last,
    // Write client
    output logic                     o_aw_valid,
    input  logic                     i_aw_ready,
    output dma_aw_t                  o_aw,
    output logic                     o_w_valid,
    input  logic                     i_w_ready,
    output dma_w_t                   o_w,
    // Status
    output logic                     o_empty
);

  localparam int BEAT_W = AXI_DATA_W + AXI_STRB_W;
  localparam int HDR_W = AXI_ADDR_W + BEAT_LEN_W + 1;
  localparam int GRANT_W = BEAT_LEN_W + 1;
  localparam int BURST_BYTES_W = $clog2(BURST_BEATS * AXI_STRB_W);

  // ===========================================================================
  // Burst assembly
  // ===========================================================================
  logic [AXI_ADDR_W-1:0] open_addr_r;
  logic [  BEAT_LEN_W:0] open_count_r;
  logic                  open_r;
  logic                  data_ready;
  logic                  hdr_ready;
  logic                  hdr_push;
  logic [     HDR_W-1:0] hdr_in;
  logic                  beat_push;
  logic                  pad_push;
  logic                  pad_last;
  logic                  fill_push;

  // A burst's header is pushed with its last beat, so AW never precedes data.
  // A flush fills an open burst to its full length with blank beats, and the
  // burst is then written with its strobes off.
  assign pad_last  = open_count_r == (BEAT_LEN_W + 1)'(BURST_BEATS - 1);
  assign pad_push  = i_flush && open_r && data_ready && hdr_ready;
  assign o_ready   = i_flush ? !open_r || hdr_ready : data_ready && hdr_ready;
  assign beat_push = i_valid && !i_flush && data_ready && hdr_ready;
  assign fill_push = beat_push || pad_push;

  always_comb begin
    hdr_push = 1'b0;
    hdr_in   = '0;
    if (pad_push && pad_last) begin
      hdr_push = 1'b1;
      hdr_in   = {open_addr_r, BEAT_LEN_W'(open_count_r), 1'b1};
    end else if (beat_push && i_last) begin
      hdr_push = 1'b1;
      hdr_in   = {open_r ? open_addr_r : i_addr, BEAT_LEN_W'(open_count_r), 1'b0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= 1'b0;
      open_count_r <= '0;
    end else if (pad_push) begin
      open_r       <= !pad_last;
      open_count_r <= pad_last ? '0 : open_count_r + 1'b1;
    end else if (beat_push) begin
      open_r       <= !i_last;
      open_count_r <= i_last ? '0 : open_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_push && !open_r) open_addr_r <= i_addr;
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  logic                  data_valid;
  logic [    BEAT_W-1:0] data_out;
  logic                  hdr_valid;
  logic [     HDR_W-1:0] hdr_out;
  logic                  grant_ready;
  logic                  grant_valid;
  logic [   GRANT_W-1:0] grant_out;
  logic                  aw_take;
  logic                  w_take;
  logic                  w_last;
  logic [BEAT_LEN_W-1:0] w_count_r;

  tdbs_fifo_ram #(
      .WIDTH(BEAT_W),
      .DEPTH(DEPTH)
  ) u_data (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fill_push),
      .o_ready(data_ready),
      .i_data (pad_push ? '0 : {i_data, i_strb}),
      .o_valid(data_valid),
      .i_ready(w_take),
      .o_data (data_out),
      .o_count()
  );

  tdbs_fifo #(
      .WIDTH(HDR_W),
      .DEPTH(2)
  ) u_hdr (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(hdr_push),
      .o_ready(hdr_ready),
      .i_data (hdr_in),
      .o_valid(hdr_valid),
      .i_ready(aw_take),
      .o_data (hdr_out),
      .o_count()
  );

  assign o_aw_valid = hdr_valid && grant_ready;
  assign o_aw.addr  = hdr_out[HDR_W-1-:AXI_ADDR_W];
  assign o_aw.len   = hdr_out[BEAT_LEN_W:1];
  assign aw_take    = o_aw_valid && i_aw_ready;

  // Bursts granted and owing W beats; a flush turns their strobes off
  tdbs_fifo #(
      .WIDTH(GRANT_W),
      .DEPTH(4)
  ) u_grant (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_take),
      .o_ready(grant_ready),
      .i_data ({hdr_out[BEAT_LEN_W:1], hdr_out[0] | i_flush}),
      .o_valid(grant_valid),
      .i_ready(w_last),
      .o_data (grant_out),
      .o_count()
  );

  assign o_w_valid = grant_valid && data_valid;
  assign o_w.data  = data_out[BEAT_W-1-:AXI_DATA_W];
  assign o_w.strb  = grant_out[0] ? '0 : data_out[AXI_STRB_W-1:0];
  assign o_w.last  = (w_count_r == grant_out[GRANT_W-1:1]);
  assign w_take    = o_w_valid && i_w_ready;
  assign w_last    = w_take && o_w.last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) w_count_r <= '0;
    else if (w_last) w_count_r <= '0;
    else if (w_take) w_count_r <= w_count_r + 1'b1;
  end

  assign o_empty = !open_r && !hdr_valid && !grant_valid && !data_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_burst_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_count_r <= (BEAT_LEN_W+1)'(BURST_BEATS - 1));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(
      o_aw
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_w_valid && !i_w_ready |=> o_w_valid && $stable(
      o_w
  ));
  a_w_has_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_take |-> grant_valid);
  a_pad_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   pad_push |-> open_addr_r[BURST_BYTES_W-1:0] == '0);
  a_flush_closes_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_flush ##1 !i_flush |-> !open_r);
`endif

endmodule
