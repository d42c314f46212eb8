// =============================================================================
// tb_itfm_front.sv : ingest, chirp store and range FFT in a chain
// =============================================================================

module tb_itfm_front
  import tdbs_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_axis_tvalid,
    output logic                  o_axis_tready,
    input  logic [AXI_DATA_W-1:0] i_axis_tdata,
    input  logic [   TUSER_W-1:0] i_axis_tuser,

    // next configuration, as ctl presents it to ingest
    input logic [ NS_W-1:0] i_cfg_samples,
    input logic [ NL_W-1:0] i_cfg_loops,
    input logic [NTX_W-1:0] i_cfg_ntx,
    input logic [     23:0] i_cfg_gap,

    // context fields of every tag packed side by side
    input logic [       NUM_CTX*NS_W-1:0] i_ctx_samples,
    input logic [      NUM_CTX*NTX_W-1:0] i_ctx_ntx,
    input logic [NUM_CTX*RFFT_STAGES-1:0] i_ctx_scale,

    input  logic             i_start_ok,
    input  logic [TAG_W-1:0] i_start_tag,
    output logic             o_frame_start,
    output logic             o_overflow_valid,
    output logic [TAG_W-1:0] o_overflow_tag,
    output logic             o_frame_end_valid,
    output logic [TAG_W-1:0] o_frame_end_tag,
    output logic             o_store_ready,

    output logic             o_bin_valid,
    input  logic             i_bin_ready,
    output logic [      1:0] o_bin_kind,
    output logic [TAG_W-1:0] o_bin_tag,
    output logic             o_bin_last,
    output logic             o_bin_drop
);

  cfg_t                    next_cfg;
  ctx_t      [NUM_CTX-1:0] ctx;
  acq_stat_t               stat;
  logic                    beat_valid;
  logic                    beat_ready;
  ing_beat_t               beat;
  logic                    smp_valid;
  logic                    smp_ready;
  smp_t                    smp;
  rbin_t                   bin;
  tbl_wr_t                 tbl_wr;
  logic                    unused_acquiring;
  logic                    unused_refresh_busy;
  logic                    unused_sat_valid;
  logic      [  TAG_W-1:0] unused_sat_tag;
  logic      [       15:0] unused_sat_count;

  always_comb begin
    next_cfg             = '0;
    next_cfg.n_samples   = i_cfg_samples;
    next_cfg.n_loops     = i_cfg_loops;
    next_cfg.n_tx        = i_cfg_ntx;
    next_cfg.chirp_gap   = i_cfg_gap;
    next_cfg.max_missing = 10'd1023;
    for (int t = 0; t < NUM_CTX; t++) begin
      ctx[t]                = '0;
      ctx[t].valid          = 1'b1;
      ctx[t].cfg.n_samples  = i_ctx_samples[t*NS_W+:NS_W];
      ctx[t].cfg.n_tx       = i_ctx_ntx[t*NTX_W+:NTX_W];
      ctx[t].cfg.rfft_scale = i_ctx_scale[t*RFFT_STAGES+:RFFT_STAGES];
      ctx[t].cfg.sat_weight = 16'h8000;
    end
  end

  assign tbl_wr = '0;

  tdbs_ingest u_ingest (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_time_ns        ('0),
      .i_axis_tvalid    (i_axis_tvalid),
      .o_axis_tready    (o_axis_tready),
      .i_axis_tdata     (i_axis_tdata),
      .i_axis_tuser     (i_axis_tuser),
      .i_soft_reset     (1'b0),
      .i_discard_all    (1'b0),
      .i_enable         (1'b1),
      .i_next_cfg       (next_cfg),
      .i_start_ok       (i_start_ok),
      .i_start_tag      (i_start_tag),
      .o_frame_start    (o_frame_start),
      .i_acq_drop       (1'b0),
      .o_overflow_valid (o_overflow_valid),
      .o_overflow_tag   (o_overflow_tag),
      .o_frame_end_valid(o_frame_end_valid),
      .o_frame_end_stat (stat),
      .o_acquiring      (unused_acquiring),
      .o_beat_valid     (beat_valid),
      .i_beat_ready     (beat_ready),
      .o_beat           (beat)
  );

  assign o_frame_end_tag = stat.tag;
  assign o_store_ready   = beat_ready;

  tdbs_itfm u_itfm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctx       (ctx),
      .i_soft_reset(1'b0),
      .i_beat_valid(beat_valid),
      .o_beat_ready(beat_ready),
      .i_beat      (beat),
      .o_smp_valid (smp_valid),
      .i_smp_ready (smp_ready),
      .o_smp       (smp)
  );

  tdbs_rfft u_rfft (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_ctx              (ctx),
      .i_soft_reset       (1'b0),
      .i_tbl_wr_valid     (1'b0),
      .i_tbl_wr           (tbl_wr),
      .i_tbl_refresh_valid(1'b0),
      .i_tbl_refresh_bank (1'b0),
      .o_tbl_refresh_busy (unused_refresh_busy),
      .i_smp_valid        (smp_valid),
      .o_smp_ready        (smp_ready),
      .i_smp              (smp),
      .o_bin_valid        (o_bin_valid),
      .i_bin_ready        (i_bin_ready),
      .o_bin              (bin),
      .o_sat_valid        (unused_sat_valid),
      .o_sat_tag          (unused_sat_tag),
      .o_sat_count        (unused_sat_count)
  );

  assign o_bin_kind = bin.kind;
  assign o_bin_tag  = bin.tag;
  assign o_bin_last = bin.last;
  assign o_bin_drop = bin.drop;

endmodule
