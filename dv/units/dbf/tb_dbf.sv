// =============================================================================
// tb_dbf.sv : flat-port harness around tdbs_dbf for cocotb
// =============================================================================

module tb_dbf
  import tdbs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // contexts, one field of every tag packed side by side
    input logic [     NUM_CTX*NTX_W-1:0] i_ctx_ntx,
    input logic [   NUM_CTX*LOG2N_W-1:0] i_ctx_log2_nr,
    input logic [   NUM_CTX*LOG2N_W-1:0] i_ctx_log2_nd,
    input logic [           NUM_CTX-1:0] i_ctx_cal_bank,
    input logic [NUM_CTX*AXI_ADDR_W-1:0] i_ctx_cmap_base,
    input logic [     NUM_CTX*LOG_W-1:0] i_ctx_margin,

    input logic i_soft_reset,
    input logic i_flush,
    input logic i_tbl_wr_valid,
    // {sel, bank, index, data}
    input logic [43:0] i_tbl_wr,
    input logic i_tbl_refresh_valid,
    input logic i_tbl_refresh_bank,
    output logic o_tbl_refresh_busy,

    // {tag, col, dop, rsub, ch, first, last, lane1, lane0}
    input  logic        i_dop_valid,
    output logic        o_dop_ready,
    input  logic [87:0] i_dop,

    // {tag, range_bin, dop, power, det, last}
    input  logic        i_dec_valid,
    output logic        o_dec_ready,
    input  logic [36:0] i_dec,

    // {addr, len}
    output logic         o_cm_aw_valid,
    input  logic         i_cm_aw_ready,
    output logic [ 43:0] o_cm_aw,
    // {data, strb, last}
    output logic         o_cm_w_valid,
    input  logic         i_cm_w_ready,
    output logic [144:0] o_cm_w,
    input  logic         i_cm_b_valid,
    input  logic [  1:0] i_cm_b_resp,

    // {tag, range_bin, dop, word, last}
    output logic        o_det_valid,
    input  logic        i_det_ready,
    output logic [51:0] o_det,

    output logic             o_p1_done_valid,
    output logic [TAG_W-1:0] o_p1_done_tag,
    output logic             o_p1_done_err,
    output logic             o_idle
);

  ctx_t      [NUM_CTX-1:0] ctx;
  tbl_wr_t                 tbl_wr;
  dop_smp_t                dop;
  cfar_dec_t               dec;
  dma_aw_t                 cm_aw;
  dma_w_t                  cm_w;
  det_t                    det;

  always_comb begin
    for (int tag = 0; tag < NUM_CTX; tag++) begin
      ctx[tag]                  = '0;
      ctx[tag].valid            = 1'b1;
      ctx[tag].cfg.n_tx         = i_ctx_ntx[tag*NTX_W+:NTX_W];
      ctx[tag].cfg.cmap_base    = i_ctx_cmap_base[tag*AXI_ADDR_W+:AXI_ADDR_W];
      ctx[tag].cfg.alias_margin = i_ctx_margin[tag*LOG_W+:LOG_W];
      ctx[tag].log2_nr          = i_ctx_log2_nr[tag*LOG2N_W+:LOG2N_W];
      ctx[tag].log2_nd          = i_ctx_log2_nd[tag*LOG2N_W+:LOG2N_W];
      ctx[tag].cal_bank         = i_ctx_cal_bank[tag];
    end
  end

  assign tbl_wr.sel    = tbl_sel_e'(i_tbl_wr[43:42]);
  assign tbl_wr.bank   = i_tbl_wr[41];
  assign tbl_wr.index  = i_tbl_wr[40:32];
  assign tbl_wr.data   = i_tbl_wr[31:0];

  assign dop.tag       = i_dop[87:86];
  assign dop.col       = i_dop[85:80];
  assign dop.dop       = i_dop[79:72];
  assign dop.rsub      = i_dop[71:70];
  assign dop.ch        = i_dop[69:66];
  assign dop.first     = i_dop[65];
  assign dop.last      = i_dop[64];
  assign dop.lane      = i_dop[63:0];

  assign dec.tag       = i_dec[36:35];
  assign dec.range_bin = i_dec[34:26];
  assign dec.dop       = i_dec[25:18];
  assign dec.power     = i_dec[17:2];
  assign dec.det       = i_dec[1];
  assign dec.last      = i_dec[0];

  assign o_cm_aw       = {cm_aw.addr, cm_aw.len};
  assign o_cm_w        = {cm_w.data, cm_w.strb, cm_w.last};
  assign o_det         = {det.tag, det.range_bin, det.dop, det.word, det.last};

  tdbs_dbf u_dbf (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_ctx              (ctx),
      .i_soft_reset       (i_soft_reset),
      .i_flush            (i_flush),
      .i_tbl_wr_valid     (i_tbl_wr_valid),
      .i_tbl_wr           (tbl_wr),
      .i_tbl_refresh_valid(i_tbl_refresh_valid),
      .i_tbl_refresh_bank (i_tbl_refresh_bank),
      .o_tbl_refresh_busy (o_tbl_refresh_busy),
      .i_dop_valid        (i_dop_valid),
      .o_dop_ready        (o_dop_ready),
      .i_dop              (dop),
      .i_dec_valid        (i_dec_valid),
      .o_dec_ready        (o_dec_ready),
      .i_dec              (dec),
      .o_cm_aw_valid      (o_cm_aw_valid),
      .i_cm_aw_ready      (i_cm_aw_ready),
      .o_cm_aw            (cm_aw),
      .o_cm_w_valid       (o_cm_w_valid),
      .i_cm_w_ready       (i_cm_w_ready),
      .o_cm_w             (cm_w),
      .i_cm_b_valid       (i_cm_b_valid),
      .i_cm_b_resp        (i_cm_b_resp),
      .o_det_valid        (o_det_valid),
      .i_det_ready        (i_det_ready),
      .o_det              (det),
      .o_p1_done_valid    (o_p1_done_valid),
      .o_p1_done_tag      (o_p1_done_tag),
      .o_p1_done_err      (o_p1_done_err),
      .o_idle             (o_idle)
  );

endmodule
