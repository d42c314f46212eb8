// =============================================================================
// tb_ingest.sv : flat-port harness around tdbs_ingest for cocotb
// =============================================================================

module tb_ingest
  import tdbs_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [    TIME_W-1:0] i_time_ns,
    input  logic                  i_axis_tvalid,
    output logic                  o_axis_tready,
    input  logic [AXI_DATA_W-1:0] i_axis_tdata,
    input  logic [   TUSER_W-1:0] i_axis_tuser,
    input  logic                  i_soft_reset,
    input  logic                  i_discard_all,
    input  logic                  i_enable,

    // next configuration
    input logic [ NS_W-1:0] i_cfg_samples,
    input logic [ NL_W-1:0] i_cfg_loops,
    input logic [NTX_W-1:0] i_cfg_ntx,
    input logic [     23:0] i_cfg_gap,
    input logic [      9:0] i_cfg_max_missing,
    input logic [      3:0] i_cfg_dc_shift,
    input logic [      9:0] i_cfg_sat_thresh,

    input  logic              i_start_ok,
    input  logic [ TAG_W-1:0] i_start_tag,
    output logic              o_frame_start,
    input  logic              i_acq_drop,
    output logic              o_overflow_valid,
    output logic [ TAG_W-1:0] o_overflow_tag,
    output logic              o_frame_end_valid,
    output logic [ TAG_W-1:0] o_end_tag,
    output logic [TIME_W-1:0] o_end_time,
    output logic [       9:0] o_end_missing,
    output logic [       9:0] o_end_crc,
    output logic [       9:0] o_end_short_long,
    output logic [       9:0] o_end_duplicate,
    output logic [       9:0] o_end_sat_rx,
    output logic              o_end_drop_missing,
    output logic              o_acquiring,

    output logic                  o_beat_valid,
    input  logic                  i_beat_ready,
    output logic [           1:0] o_beat_kind,
    output logic [     TAG_W-1:0] o_beat_tag,
    output logic [    LOOP_W-1:0] o_beat_loop,
    output logic [      TX_W-1:0] o_beat_tx,
    output logic [      NS_W-1:0] o_beat_index,
    output logic [AXI_DATA_W-1:0] o_beat_data,
    output logic                  o_beat_zero,
    output logic [    NUM_RX-1:0] o_beat_rx_sat,
    output logic                  o_beat_drop
);

  cfg_t      next_cfg;
  acq_stat_t stat;
  ing_beat_t beat;

  always_comb begin
    next_cfg             = '0;
    next_cfg.n_samples   = i_cfg_samples;
    next_cfg.n_loops     = i_cfg_loops;
    next_cfg.n_tx        = i_cfg_ntx;
    next_cfg.chirp_gap   = i_cfg_gap;
    next_cfg.max_missing = i_cfg_max_missing;
    next_cfg.dc_shift    = i_cfg_dc_shift;
    next_cfg.sat_thresh  = i_cfg_sat_thresh;
  end

  tdbs_ingest u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_time_ns        (i_time_ns),
      .i_axis_tvalid    (i_axis_tvalid),
      .o_axis_tready    (o_axis_tready),
      .i_axis_tdata     (i_axis_tdata),
      .i_axis_tuser     (i_axis_tuser),
      .i_soft_reset     (i_soft_reset),
      .i_discard_all    (i_discard_all),
      .i_enable         (i_enable),
      .i_next_cfg       (next_cfg),
      .i_start_ok       (i_start_ok),
      .i_start_tag      (i_start_tag),
      .o_frame_start    (o_frame_start),
      .i_acq_drop       (i_acq_drop),
      .o_overflow_valid (o_overflow_valid),
      .o_overflow_tag   (o_overflow_tag),
      .o_frame_end_valid(o_frame_end_valid),
      .o_frame_end_stat (stat),
      .o_acquiring      (o_acquiring),
      .o_beat_valid     (o_beat_valid),
      .i_beat_ready     (i_beat_ready),
      .o_beat           (beat)
  );

  assign o_end_tag          = stat.tag;
  assign o_end_time         = stat.t_last;
  assign o_end_missing      = stat.missing;
  assign o_end_crc          = stat.crc;
  assign o_end_short_long   = stat.short_long;
  assign o_end_duplicate    = stat.duplicate;
  assign o_end_sat_rx       = stat.sat_rx;
  assign o_end_drop_missing = stat.drop_missing;

  assign o_beat_kind        = beat.kind;
  assign o_beat_tag         = beat.tag;
  assign o_beat_loop        = beat.loop;
  assign o_beat_tx          = beat.tx;
  assign o_beat_index       = beat.index;
  assign o_beat_data        = beat.data;
  assign o_beat_zero        = beat.zero;
  assign o_beat_rx_sat      = beat.rx_sat;
  assign o_beat_drop        = beat.drop;

endmodule
