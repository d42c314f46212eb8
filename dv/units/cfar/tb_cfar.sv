// =============================================================================
// tb_cfar.sv : flat-port harness around tdbs_cfar
// =============================================================================

module tb_cfar
  import tdbs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_reset,
    input logic i_flush,

    // context fields of every tag packed side by side
    input logic [  NUM_CTX*NTX_W-1:0] i_ctx_ntx,
    input logic [NUM_CTX*LOG2N_W-1:0] i_ctx_log2_nr,
    input logic [NUM_CTX*LOG2N_W-1:0] i_ctx_log2_nd,
    input logic [      NUM_CTX*5-1:0] i_ctx_rank,
    input logic [      NUM_CTX*2-1:0] i_ctx_guard,
    input logic [  NUM_CTX*LOG_W-1:0] i_ctx_os_alpha,
    input logic [  NUM_CTX*LOG_W-1:0] i_ctx_ca_alpha,

    input  logic              i_dop_valid,
    output logic              o_dop_ready,
    input  logic [ TAG_W-1:0] i_dop_tag,
    input  logic [ COL_W-1:0] i_dop_col,
    input  logic [ DOP_W-1:0] i_dop_dop,
    input  logic [       1:0] i_dop_rsub,
    input  logic [  CH_W-1:0] i_dop_ch,
    input  logic              i_dop_first,
    input  logic              i_dop_last,
    input  logic [CPLX_W-1:0] i_dop_lane0,
    input  logic [CPLX_W-1:0] i_dop_lane1,

    output logic             o_dec_valid,
    input  logic             i_dec_ready,
    output logic [TAG_W-1:0] o_dec_tag,
    output logic [BIN_W-1:0] o_dec_range,
    output logic [DOP_W-1:0] o_dec_dop,
    output logic [LOG_W-1:0] o_dec_power,
    output logic             o_dec_det,
    output logic             o_dec_last,

    output logic             o_stat_valid,
    output logic [TAG_W-1:0] o_stat_tag,
    output logic [     10:0] o_stat_det_count,
    output logic [     15:0] o_stat_det_over,
    output logic             o_idle
);

  ctx_t      [NUM_CTX-1:0] ctx;
  dop_smp_t                dop;
  cfar_dec_t               dec;
  p1_stat_t                stat;

  // Context
  for (genvar i = 0; i < NUM_CTX; i++) begin : g_ctx
    always_comb begin
      ctx[i]                   = '0;
      ctx[i].valid             = 1'b1;
      ctx[i].cfg.n_tx          = i_ctx_ntx[i*NTX_W+:NTX_W];
      ctx[i].log2_nr           = i_ctx_log2_nr[i*LOG2N_W+:LOG2N_W];
      ctx[i].log2_nd           = i_ctx_log2_nd[i*LOG2N_W+:LOG2N_W];
      ctx[i].cfg.cfar_rank     = i_ctx_rank[i*5+:5];
      ctx[i].cfg.cfar_guard    = i_ctx_guard[i*2+:2];
      ctx[i].cfg.cfar_os_alpha = i_ctx_os_alpha[i*LOG_W+:LOG_W];
      ctx[i].cfg.cfar_ca_alpha = i_ctx_ca_alpha[i*LOG_W+:LOG_W];
    end
  end

  // Doppler stream
  assign dop.tag   = i_dop_tag;
  assign dop.col   = i_dop_col;
  assign dop.dop   = i_dop_dop;
  assign dop.rsub  = i_dop_rsub;
  assign dop.ch    = i_dop_ch;
  assign dop.first = i_dop_first;
  assign dop.last  = i_dop_last;
  assign dop.lane  = {i_dop_lane1, i_dop_lane0};

  tdbs_cfar u_cfar (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctx       (ctx),
      .i_soft_reset(i_soft_reset),
      .i_flush     (i_flush),
      .i_dop_valid (i_dop_valid),
      .o_dop_ready (o_dop_ready),
      .i_dop       (dop),
      .o_dec_valid (o_dec_valid),
      .i_dec_ready (i_dec_ready),
      .o_dec       (dec),
      .o_stat_valid(o_stat_valid),
      .o_stat      (stat),
      .o_idle      (o_idle)
  );

  // Decisions and frame report
  assign o_dec_tag        = dec.tag;
  assign o_dec_range      = dec.range_bin;
  assign o_dec_dop        = dec.dop;
  assign o_dec_power      = dec.power;
  assign o_dec_det        = dec.det;
  assign o_dec_last       = dec.last;

  assign o_stat_tag       = stat.tag;
  assign o_stat_det_count = stat.det_count;
  assign o_stat_det_over  = stat.det_over;

endmodule
