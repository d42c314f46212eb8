// =============================================================================
// tb_p1.sv : flat-port harness around tdbs_dfft and tdbs_cfar
// =============================================================================

module tb_p1
  import tdbs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_reset,
    input logic i_flush,

    // context fields of every tag packed side by side
    input logic [      NUM_CTX*NTX_W-1:0] i_ctx_ntx,
    input logic [    NUM_CTX*LOG2N_W-1:0] i_ctx_log2_nr,
    input logic [    NUM_CTX*LOG2N_W-1:0] i_ctx_log2_nd,
    input logic [NUM_CTX*DFFT_STAGES-1:0] i_ctx_scale,
    input logic [            NUM_CTX-1:0] i_ctx_bank,
    input logic [          NUM_CTX*5-1:0] i_ctx_rank,
    input logic [          NUM_CTX*2-1:0] i_ctx_guard,
    input logic [      NUM_CTX*LOG_W-1:0] i_ctx_os_alpha,
    input logic [      NUM_CTX*LOG_W-1:0] i_ctx_ca_alpha,

    input  logic             i_tbl_wr_valid,
    input  logic [      1:0] i_tbl_sel,
    input  logic             i_tbl_bank,
    input  logic [BIN_W-1:0] i_tbl_index,
    input  logic [     31:0] i_tbl_data,
    input  logic             i_refresh_valid,
    input  logic             i_refresh_bank,
    output logic             o_refresh_busy,

    input  logic              i_col_valid,
    output logic              o_col_ready,
    input  logic [ TAG_W-1:0] i_col_tag,
    input  logic [ COL_W-1:0] i_col_col,
    input  logic [LOOP_W-1:0] i_col_loop,
    input  logic [       1:0] i_col_rsub,
    input  logic [  CH_W-1:0] i_col_ch,
    input  logic              i_col_first,
    input  logic              i_col_last,
    input  logic [CPLX_W-1:0] i_col_lane0,
    input  logic [CPLX_W-1:0] i_col_lane1,

    // Doppler stream as seen by both consumers; i_dbf_ready stands in for dbf
    output logic              o_dop_valid,
    output logic              o_dop_ready,
    output logic              o_cfar_ready,
    input  logic              i_dbf_ready,
    output logic [ TAG_W-1:0] o_dop_tag,
    output logic [ COL_W-1:0] o_dop_col,
    output logic [ DOP_W-1:0] o_dop_dop,
    output logic [       1:0] o_dop_rsub,
    output logic [  CH_W-1:0] o_dop_ch,
    output logic              o_dop_first,
    output logic              o_dop_last,
    output logic [CPLX_W-1:0] o_dop_lane0,
    output logic [CPLX_W-1:0] o_dop_lane1,

    output logic             o_dec_valid,
    input  logic             i_dec_ready,
    output logic [TAG_W-1:0] o_dec_tag,
    output logic [BIN_W-1:0] o_dec_range,
    output logic [DOP_W-1:0] o_dec_dop,
    output logic [LOG_W-1:0] o_dec_power,
    output logic             o_dec_det,
    output logic             o_dec_last,

    output logic             o_sat_valid,
    output logic [TAG_W-1:0] o_sat_tag,
    output logic [     15:0] o_sat_count,
    output logic             o_stat_valid,
    output logic [TAG_W-1:0] o_stat_tag,
    output logic [     10:0] o_stat_det_count,
    output logic [     15:0] o_stat_det_over,
    output logic             o_dfft_idle,
    output logic             o_cfar_idle
);

  ctx_t      [NUM_CTX-1:0] ctx;
  tbl_wr_t                 tbl_wr;
  col_smp_t                col;
  dop_smp_t                dop;
  cfar_dec_t               dec;
  p1_stat_t                stat;
  logic                    dop_valid;
  logic                    cfar_ready;
  logic                    cfar_valid;

  always_comb begin
    for (int t = 0; t < NUM_CTX; t++) begin
      ctx[t]                   = '0;
      ctx[t].valid             = 1'b1;
      ctx[t].cfg.n_tx          = i_ctx_ntx[t*NTX_W+:NTX_W];
      ctx[t].log2_nr           = i_ctx_log2_nr[t*LOG2N_W+:LOG2N_W];
      ctx[t].log2_nd           = i_ctx_log2_nd[t*LOG2N_W+:LOG2N_W];
      ctx[t].cfg.dfft_scale    = i_ctx_scale[t*DFFT_STAGES+:DFFT_STAGES];
      ctx[t].dwin_bank         = i_ctx_bank[t];
      ctx[t].cfg.cfar_rank     = i_ctx_rank[t*5+:5];
      ctx[t].cfg.cfar_guard    = i_ctx_guard[t*2+:2];
      ctx[t].cfg.cfar_os_alpha = i_ctx_os_alpha[t*LOG_W+:LOG_W];
      ctx[t].cfg.cfar_ca_alpha = i_ctx_ca_alpha[t*LOG_W+:LOG_W];
    end
  end

  assign tbl_wr.sel   = tbl_sel_e'(i_tbl_sel);
  assign tbl_wr.bank  = i_tbl_bank;
  assign tbl_wr.index = i_tbl_index;
  assign tbl_wr.data  = i_tbl_data;

  assign col.tag   = i_col_tag;
  assign col.col   = i_col_col;
  assign col.loop  = i_col_loop;
  assign col.rsub  = i_col_rsub;
  assign col.ch    = i_col_ch;
  assign col.first = i_col_first;
  assign col.last  = i_col_last;
  assign col.lane  = {i_col_lane1, i_col_lane0};

  // same fork as the top level
  assign cfar_valid  = dop_valid & i_dbf_ready;
  assign o_dop_ready = cfar_ready & i_dbf_ready;
  assign o_dop_valid = dop_valid;
  assign o_cfar_ready = cfar_ready;

  tdbs_dfft u_dfft (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_ctx              (ctx),
      .i_soft_reset       (i_soft_reset),
      .i_flush            (i_flush),
      .i_tbl_wr_valid     (i_tbl_wr_valid),
      .i_tbl_wr           (tbl_wr),
      .i_tbl_refresh_valid(i_refresh_valid),
      .i_tbl_refresh_bank (i_refresh_bank),
      .o_tbl_refresh_busy (o_refresh_busy),
      .i_col_valid        (i_col_valid),
      .o_col_ready        (o_col_ready),
      .i_col              (col),
      .o_dop_valid        (dop_valid),
      .i_dop_ready        (o_dop_ready),
      .o_dop              (dop),
      .o_sat_valid        (o_sat_valid),
      .o_sat_tag          (o_sat_tag),
      .o_sat_count        (o_sat_count),
      .o_idle             (o_dfft_idle)
  );

  tdbs_cfar u_cfar (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctx       (ctx),
      .i_soft_reset(i_soft_reset),
      .i_flush     (i_flush),
      .i_dop_valid (cfar_valid),
      .o_dop_ready (cfar_ready),
      .i_dop       (dop),
      .o_dec_valid (o_dec_valid),
      .i_dec_ready (i_dec_ready),
      .o_dec       (dec),
      .o_stat_valid(o_stat_valid),
      .o_stat      (stat),
      .o_idle      (o_cfar_idle)
  );

  assign o_dop_tag        = dop.tag;
  assign o_dop_col        = dop.col;
  assign o_dop_dop        = dop.dop;
  assign o_dop_rsub       = dop.rsub;
  assign o_dop_ch         = dop.ch;
  assign o_dop_first      = dop.first;
  assign o_dop_last       = dop.last;
  assign o_dop_lane0      = dop.lane[0];
  assign o_dop_lane1      = dop.lane[1];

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
