// =============================================================================
// tb_itfm_mitig.sv : tdbs_itfm harness with mitigation settings
// =============================================================================

module tb_itfm_mitig
  import tdbs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_soft_reset,

    // context fields of every tag packed side by side
    input logic [ NUM_CTX*NS_W-1:0] i_ctx_samples,
    input logic [NUM_CTX*NTX_W-1:0] i_ctx_ntx,
    input logic [   NUM_CTX*16-1:0] i_ctx_weight,
    input logic [      NUM_CTX-1:0] i_ctx_enable,
    input logic [    NUM_CTX*2-1:0] i_ctx_dilate,
    input logic [    NUM_CTX*8-1:0] i_ctx_factor,
    input logic [    NUM_CTX*4-1:0] i_ctx_whole,

    input  logic                  i_beat_valid,
    output logic                  o_beat_ready,
    input  logic [           1:0] i_beat_kind,
    input  logic [     TAG_W-1:0] i_beat_tag,
    input  logic [    LOOP_W-1:0] i_beat_loop,
    input  logic [      TX_W-1:0] i_beat_tx,
    input  logic [      NS_W-1:0] i_beat_index,
    input  logic [AXI_DATA_W-1:0] i_beat_data,
    input  logic                  i_beat_zero,
    input  logic [    NUM_RX-1:0] i_beat_rx_sat,
    input  logic                  i_beat_drop,

    output logic              o_smp_valid,
    input  logic              i_smp_ready,
    output logic [       1:0] o_smp_kind,
    output logic [ TAG_W-1:0] o_smp_tag,
    output logic [LOOP_W-1:0] o_smp_loop,
    output logic [  TX_W-1:0] o_smp_tx,
    output logic [  RX_W-1:0] o_smp_rx,
    output logic [  NS_W-1:0] o_smp_index,
    output logic              o_smp_last,
    output logic [CPLX_W-1:0] o_smp_sample,
    output logic              o_smp_drop
);

  ctx_t      [NUM_CTX-1:0] ctx;
  ing_beat_t               beat;
  smp_t                    smp;

  always_comb begin
    for (int t = 0; t < NUM_CTX; t++) begin
      ctx[t]                = '0;
      ctx[t].valid          = 1'b1;
      ctx[t].cfg.n_samples  = i_ctx_samples[t*NS_W+:NS_W];
      ctx[t].cfg.n_tx       = i_ctx_ntx[t*NTX_W+:NTX_W];
      ctx[t].cfg.sat_weight = i_ctx_weight[t*16+:16];
      ctx[t].cfg.itfm_enable = i_ctx_enable[t];
      ctx[t].cfg.itfm_dilate = i_ctx_dilate[t*2+:2];
      ctx[t].cfg.itfm_factor = i_ctx_factor[t*8+:8];
      ctx[t].cfg.itfm_whole  = i_ctx_whole[t*4+:4];
    end
  end

  assign beat.kind   = tok_e'(i_beat_kind);
  assign beat.tag    = i_beat_tag;
  assign beat.loop   = i_beat_loop;
  assign beat.tx     = i_beat_tx;
  assign beat.index  = i_beat_index;
  assign beat.data   = i_beat_data;
  assign beat.zero   = i_beat_zero;
  assign beat.rx_sat = i_beat_rx_sat;
  assign beat.drop   = i_beat_drop;

  tdbs_itfm u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctx        (ctx),
      .i_soft_reset (i_soft_reset),
      .i_beat_valid (i_beat_valid),
      .o_beat_ready (o_beat_ready),
      .i_beat       (beat),
      .o_smp_valid  (o_smp_valid),
      .i_smp_ready  (i_smp_ready),
      .o_smp        (smp)
  );

  assign o_smp_kind   = smp.kind;
  assign o_smp_tag    = smp.tag;
  assign o_smp_loop   = smp.loop;
  assign o_smp_tx     = smp.tx;
  assign o_smp_rx     = smp.rx;
  assign o_smp_index  = smp.index;
  assign o_smp_last   = smp.last;
  assign o_smp_sample = smp.sample;
  assign o_smp_drop   = smp.drop;

endmodule
