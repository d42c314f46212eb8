// =============================================================================
// tdbs_dma_wr.sv : AXI4 write arbitration, W ordering and B routing
// =============================================================================

module tdbs_dma_wr
  import tdbs_pkg::*;
#(
    parameter int NUM_CLIENTS = 6
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Clients, index = AXI write ID
    input  logic    [              NUM_CLIENTS-1:0] i_aw_valid,
    output logic    [              NUM_CLIENTS-1:0] o_aw_ready,
    input  dma_aw_t [              NUM_CLIENTS-1:0] i_aw,
    input  logic    [              NUM_CLIENTS-1:0] i_w_valid,
    output logic    [              NUM_CLIENTS-1:0] o_w_ready,
    input  dma_w_t  [              NUM_CLIENTS-1:0] i_w,
    output logic    [              NUM_CLIENTS-1:0] o_b_valid,
    output logic    [                          1:0] o_b_resp,
    // AXI4 write channels
    output logic                                    o_awvalid,
    input  logic                                    i_awready,
    output logic    [                 AXI_ID_W-1:0] o_awid,
    output logic    [               AXI_ADDR_W-1:0] o_awaddr,
    output logic    [                AXI_LEN_W-1:0] o_awlen,
    output logic                                    o_wvalid,
    input  logic                                    i_wready,
    output logic    [               AXI_DATA_W-1:0] o_wdata,
    output logic    [               AXI_STRB_W-1:0] o_wstrb,
    output logic                                    o_wlast,
    input  logic                                    i_bvalid,
    output logic                                    o_bready,
    input  logic    [                 AXI_ID_W-1:0] i_bid,
    input  logic    [                          1:0] i_bresp,
    // Status
    output logic    [$clog2(MAX_OUTSTANDING+1)-1:0] o_outstanding,
    output logic                                    o_w_pending
);

  localparam int CL_W = $clog2(NUM_CLIENTS);
  localparam int CNT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int AW_PAYLOAD_W = AXI_ID_W + AXI_ADDR_W + BEAT_LEN_W;
  localparam int W_PAYLOAD_W = AXI_DATA_W + AXI_STRB_W + 1;

  // Priority order: acquisition first, then record, cell map, list, grid, image
  localparam logic [5:0][2:0] PRIORITY = {3'd2, 3'd3, 3'd4, 3'd1, 3'd5, 3'd0};

  // ===========================================================================
  // AW arbitration
  // ===========================================================================
  logic [       CNT_W-1:0] credits_used_r;
  logic [       CNT_W-1:0] credits_used_nxt;
  logic                    aw_skid_ready;
  logic                    aw_skid_valid;
  logic [AW_PAYLOAD_W-1:0] aw_skid_data;
  logic                    order_ready;
  logic                    order_valid;
  logic [        CL_W-1:0] order_head;
  logic                    aw_grant;
  logic [        CL_W-1:0] aw_sel;
  logic                    aw_any;

  always_comb begin
    aw_any = 1'b0;
    aw_sel = '0;
    for (int p = NUM_CLIENTS - 1; p >= 0; p--) begin
      if (i_aw_valid[PRIORITY[p][CL_W-1:0]]) begin
        aw_any = 1'b1;
        aw_sel = PRIORITY[p][CL_W-1:0];
      end
    end
  end

  assign aw_grant = aw_any && aw_skid_ready && order_ready &&
                    (credits_used_r < CNT_W'(MAX_OUTSTANDING));

  always_comb begin
    o_aw_ready = '0;
    o_aw_ready[aw_sel] = aw_grant;
  end

  assign aw_skid_valid = aw_grant;
  assign aw_skid_data  = {AXI_ID_W'(aw_sel), i_aw[aw_sel].addr, i_aw[aw_sel].len};

  tdbs_skid #(
      .WIDTH(AW_PAYLOAD_W)
  ) u_aw_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_skid_valid),
      .o_ready(aw_skid_ready),
      .i_data (aw_skid_data),
      .o_valid(o_awvalid),
      .i_ready(i_awready),
      .o_data ({o_awid, o_awaddr, o_awlen[BEAT_LEN_W-1:0]})
  );

  assign o_awlen[AXI_LEN_W-1:BEAT_LEN_W] = '0;

  // ===========================================================================
  // W order and data
  // ===========================================================================
  logic                   w_skid_ready;
  logic                   w_skid_valid;
  logic [W_PAYLOAD_W-1:0] w_skid_data;
  logic                   w_take;
  logic                   w_last_take;

  tdbs_fifo #(
      .WIDTH(CL_W),
      .DEPTH(MAX_OUTSTANDING)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_grant),
      .o_ready(order_ready),
      .i_data (aw_sel),
      .o_valid(order_valid),
      .i_ready(w_last_take),
      .o_data (order_head),
      .o_count()
  );

  assign w_skid_valid = order_valid && i_w_valid[order_head];
  assign w_skid_data  = {i_w[order_head].data, i_w[order_head].strb, i_w[order_head].last};
  assign w_take       = w_skid_valid && w_skid_ready;
  assign w_last_take  = w_take && i_w[order_head].last;

  always_comb begin
    o_w_ready = '0;
    o_w_ready[order_head] = order_valid && w_skid_ready;
  end

  tdbs_skid #(
      .WIDTH(W_PAYLOAD_W)
  ) u_w_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_skid_valid),
      .o_ready(w_skid_ready),
      .i_data (w_skid_data),
      .o_valid(o_wvalid),
      .i_ready(i_wready),
      .o_data ({o_wdata, o_wstrb, o_wlast})
  );

  // ===========================================================================
  // B routing and credits
  // ===========================================================================
  logic [NUM_CLIENTS-1:0] b_valid_r;
  logic [            1:0] b_resp_r;
  logic                   b_take;

  // Responses are always taken, but never while in reset
  assign o_bready = i_rst_n;
  assign b_take   = i_bvalid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= '0;
    end else begin
      b_valid_r <= '0;
      if (b_take && (int'(i_bid) < NUM_CLIENTS)) b_valid_r[i_bid[CL_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_take) b_resp_r <= i_bresp;
  end

  assign o_b_valid = b_valid_r;
  assign o_b_resp  = b_resp_r;

  always_comb begin
    credits_used_nxt = credits_used_r;
    if (aw_grant) credits_used_nxt = credits_used_nxt + 1'b1;
    if (b_take) credits_used_nxt = credits_used_nxt - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) credits_used_r <= '0;
    else credits_used_r <= credits_used_nxt;
  end

  assign o_outstanding = credits_used_r;
  assign o_w_pending   = order_valid || o_wvalid;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_used_r <= CNT_W'(MAX_OUTSTANDING));
  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> (credits_used_r != '0));
  a_b_id_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> (int'(i_bid) < NUM_CLIENTS));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid && !i_awready |=> o_awvalid && $stable(
      {o_awid, o_awaddr, o_awlen}
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wvalid && !i_wready |=> o_wvalid && $stable(
      {o_wdata, o_wstrb, o_wlast}
  ));
  a_aw_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_aw_ready));
`endif

endmodule
