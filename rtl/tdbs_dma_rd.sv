// =============================================================================
// tdbs_dma_rd.sv : AXI4 read arbitration and R routing
// =============================================================================

module tdbs_dma_rd
  import tdbs_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Cube reader, ID = slot
    input  logic                                    i_cube_ar_valid,
    output logic                                    o_cube_ar_ready,
    input  dma_ar_t                                 i_cube_ar,
    output logic                                    o_cube_r_valid,
    output dma_r_t                                  o_cube_r,
    // Cell-map reader
    input  logic                                    i_cmr_ar_valid,
    output logic                                    o_cmr_ar_ready,
    // Only the cube reader uses the slot field
    // verilator lint_off UNUSEDSIGNAL
    input  dma_ar_t                                 i_cmr_ar,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                    o_cmr_r_valid,
    output dma_r_t                                  o_cmr_r,
    // Descriptor reader
    input  logic                                    i_desc_ar_valid,
    output logic                                    o_desc_ar_ready,
    // Only the cube reader uses the slot field
    // verilator lint_off UNUSEDSIGNAL
    input  dma_ar_t                                 i_desc_ar,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                    o_desc_r_valid,
    output dma_r_t                                  o_desc_r,
    // AXI4 read channels
    output logic                                    o_arvalid,
    input  logic                                    i_arready,
    output logic    [                 AXI_ID_W-1:0] o_arid,
    output logic    [               AXI_ADDR_W-1:0] o_araddr,
    output logic    [                AXI_LEN_W-1:0] o_arlen,
    input  logic                                    i_rvalid,
    output logic                                    o_rready,
    input  logic    [                 AXI_ID_W-1:0] i_rid,
    input  logic    [               AXI_DATA_W-1:0] i_rdata,
    // SLVERR and DECERR both count as errors
    // verilator lint_off UNUSEDSIGNAL
    input  logic    [                          1:0] i_rresp,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                    i_rlast,
    // Status
    output logic    [$clog2(MAX_OUTSTANDING+1)-1:0] o_outstanding
);

  localparam int CNT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam int AR_PAYLOAD_W = AXI_ID_W + AXI_ADDR_W + BEAT_LEN_W;

  // ===========================================================================
  // AR arbitration: descriptor, cube, cell map
  // ===========================================================================
  logic [       CNT_W-1:0] credits_used_r;
  logic [       CNT_W-1:0] credits_used_nxt;
  logic                    ar_skid_ready;
  logic                    ar_room;
  logic                    grant_desc;
  logic                    grant_cube;
  logic                    grant_cmr;
  logic                    ar_grant;
  logic [AR_PAYLOAD_W-1:0] ar_data;

  assign ar_room    = ar_skid_ready && (credits_used_r < CNT_W'(MAX_OUTSTANDING));
  assign grant_desc = ar_room && i_desc_ar_valid;
  assign grant_cube = ar_room && !i_desc_ar_valid && i_cube_ar_valid;
  assign grant_cmr  = ar_room && !i_desc_ar_valid && !i_cube_ar_valid && i_cmr_ar_valid;
  assign ar_grant   = grant_desc || grant_cube || grant_cmr;

  assign o_desc_ar_ready = grant_desc;
  assign o_cube_ar_ready = grant_cube;
  assign o_cmr_ar_ready  = grant_cmr;

  always_comb begin
    if (grant_desc) ar_data = {RID_DESC, i_desc_ar.addr, i_desc_ar.len};
    else if (grant_cube) ar_data = {AXI_ID_W'(i_cube_ar.slot), i_cube_ar.addr, i_cube_ar.len};
    else ar_data = {RID_CMAP, i_cmr_ar.addr, i_cmr_ar.len};
  end

  tdbs_skid #(
      .WIDTH(AR_PAYLOAD_W)
  ) u_ar_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ar_grant),
      .o_ready(ar_skid_ready),
      .i_data (ar_data),
      .o_valid(o_arvalid),
      .i_ready(i_arready),
      .o_data ({o_arid, o_araddr, o_arlen[BEAT_LEN_W-1:0]})
  );

  assign o_arlen[AXI_LEN_W-1:BEAT_LEN_W] = '0;

  // ===========================================================================
  // R routing
  // ===========================================================================
  logic   r_cube_r;
  logic   r_cmr_r;
  logic   r_desc_r;
  dma_r_t r_beat_r;
  logic   r_last_take;

  // Read data is always taken, but never while in reset
  assign o_rready    = i_rst_n;
  assign r_last_take = i_rvalid && i_rlast;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_cube_r <= 1'b0;
      r_cmr_r  <= 1'b0;
      r_desc_r <= 1'b0;
    end else begin
      r_cube_r <= i_rvalid && (i_rid < AXI_ID_W'(MAX_OUTSTANDING));
      r_cmr_r  <= i_rvalid && (i_rid == RID_CMAP);
      r_desc_r <= i_rvalid && (i_rid == RID_DESC);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rvalid) begin
      r_beat_r.data <= i_rdata;
      r_beat_r.slot <= i_rid[3:0];
      r_beat_r.last <= i_rlast;
      r_beat_r.err  <= i_rresp[1];
    end
  end

  assign o_cube_r_valid = r_cube_r;
  assign o_cmr_r_valid  = r_cmr_r;
  assign o_desc_r_valid = r_desc_r;
  assign o_cube_r       = r_beat_r;
  assign o_cmr_r        = r_beat_r;
  assign o_desc_r       = r_beat_r;

  // ===========================================================================
  // Credits
  // ===========================================================================
  always_comb begin
    credits_used_nxt = credits_used_r;
    if (ar_grant) credits_used_nxt = credits_used_nxt + 1'b1;
    if (r_last_take) credits_used_nxt = credits_used_nxt - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) credits_used_r <= '0;
    else credits_used_r <= credits_used_nxt;
  end

  assign o_outstanding = credits_used_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credits_used_r <= CNT_W'(MAX_OUTSTANDING));
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> (credits_used_r != '0));
  a_r_id_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rvalid |-> (i_rid < AXI_ID_W'(MAX_OUTSTANDING)) || (i_rid == RID_CMAP) ||
                                (i_rid == RID_DESC));
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_arvalid && !i_arready |=> o_arvalid && $stable(
      {o_arid, o_araddr, o_arlen}
  ));
  a_grant_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {grant_desc, grant_cube, grant_cmr}
  ));
`endif

endmodule
