// =============================================================================
// tdbs_ingest.sv : tuser decode, sequence check, DC removal
// =============================================================================

module tdbs_ingest
  import tdbs_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [TIME_W-1:0]     i_time_ns,
    input  logic                  i_axis_tvalid,
    output logic                  o_axis_tready,
    input  logic [AXI_DATA_W-1:0] i_axis_tdata,
    input  logic [TUSER_W-1:0]    i_axis_tuser,
    input  logic                  i_soft_reset,
    input  logic                  i_discard_all,
    input  logic                  i_enable,
    input  cfg_t                  i_next_cfg,
    input  logic                  i_start_ok,
    input  logic [TAG_W-1:0]      i_start_tag,
    output logic                  o_frame_start,
    input  logic                  i_acq_drop,
    output logic                  o_overflow_valid,
    output logic [TAG_W-1:0]      o_overflow_tag,
    output logic                  o_frame_end_valid,
    output acq_stat_t             o_frame_end_stat,
    output logic                  o_acquiring,
    output logic                  o_beat_valid,
    input  logic                  i_beat_ready,
    output ing_beat_t             o_beat
);

  // placeholder body, replaced by the unit owner
  assign o_axis_tready = '0;
  assign o_frame_start = '0;
  assign o_overflow_valid = '0;
  assign o_overflow_tag = '0;
  assign o_frame_end_valid = '0;
  assign o_frame_end_stat = '0;
  assign o_acquiring = '0;
  assign o_beat_valid = '0;
  assign o_beat = '0;

endmodule
