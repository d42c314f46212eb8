// =============================================================================
// tdbs_cube_fv_sva.sv : cube harness properties as concurrent SVA
// =============================================================================

module tdbs_cube_fv_sva
  import tdbs_pkg::*;
#(
    localparam int SLOTS   = MAX_OUTSTANDING,
    localparam int SLOT_W  = $clog2(SLOTS),
    localparam int CNT_W   = $clog2(BURST_BEATS + 1),
    localparam int GROUP_W = 6
) (
    input logic                                       i_clk,
    input logic                                       checking,
    input logic                                       rob_alloc,
    input logic     [    SLOT_W-1:0]                  alloc_slot,
    input logic                                       ar_take,
    input logic     [    SLOT_W-1:0]                  ar_slot,
    input logic     [     SLOTS-1:0]                  out_r,
    input logic                                       rd_en,
    input logic     [    SLOT_W-1:0]                  rd_slot,
    input logic     [BEAT_LEN_W-1:0]                  rd_beat,
    input logic     [     SLOTS-1:0]                  release_mask,
    input logic     [     SLOTS-1:0]                  live_r,
    input logic     [     SLOTS-1:0][      CNT_W-1:0] arrived_r,
    input logic     [     SLOTS-1:0][BURST_BEATS-1:0] read_r,
    input logic     [     SLOTS-1:0][BURST_BEATS-1:0] read_now,
    input logic     [     SLOTS-1:0]                  free_now,
    input logic     [     SLOTS-1:0]                  flushed_r,
    input logic     [     SLOTS-1:0][    GROUP_W-1:0] group_r,
    input logic     [   GROUP_W-1:0]                  pop_group_r,
    input logic                                       col_take,
    input col_smp_t                                   col,
    input logic                                       exp_live_r,
    input logic     [     COL_W-1:0]                  exp_col_r,
    input logic     [    LOOP_W-1:0]                  exp_loop_r,
    input logic     [           1:0]                  exp_rsub_r,
    input logic     [      TX_W-1:0]                  exp_tx_r,
    input logic     [      RX_W-1:0]                  exp_rx_r,
    input logic     [    CPLX_W-1:0]                  exp_lane0,
    input logic     [    CPLX_W-1:0]                  exp_lane1,
    input logic                                       done_valid,
    input logic                                       active_r,
    input logic                                       rd_idle,
    input logic                                       ar_valid,
    input logic                                       req_active,
    input logic                                       flush_r,
    input logic                                       last_seen_r
);

  default clocking @(posedge i_clk);
  endclocking

  // ===========================================================================
  // Slot ownership
  // ===========================================================================
  a_alloc_free :
  assert property (disable iff (!checking) rob_alloc |-> !live_r[alloc_slot]);
  a_ar_slot_free :
  assert property (disable iff (!checking) ar_take |-> !out_r[ar_slot]);

  // ===========================================================================
  // Beats leave once, after arrival, in request order
  // ===========================================================================
  a_read_arrived :
  assert property (disable iff (!checking)
                   rd_en |-> live_r[rd_slot] && arrived_r[rd_slot] > CNT_W'(rd_beat));
  a_read_once :
  assert property (disable iff (!checking) rd_en |-> !read_r[rd_slot][rd_beat]);
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_free_all_read :
    assert property (disable iff (!checking) free_now[s] |-> flushed_r[s] || (&read_now[s]));
    a_release_live :
    assert property (disable iff (!checking) release_mask[s] |-> live_r[s]);
  end
  a_read_order :
  assert property (disable iff (!checking) rd_en |-> group_r[rd_slot] == GROUP_W'(pop_group_r - 1'b1));

  // ===========================================================================
  // Lane order and data
  // ===========================================================================
  a_col_order :
  assert property (disable iff (!checking)
                   col_take && exp_live_r |-> col.col == exp_col_r && col.loop == exp_loop_r &&
                   col.rsub == exp_rsub_r && col.ch == {exp_tx_r, exp_rx_r} &&
                   col.lane[0] == exp_lane0 && col.lane[1] == exp_lane1);
  a_idle_after_last :
  assert property (disable iff (!checking) active_r && rd_idle |-> flush_r || last_seen_r);
  a_done_returned :
  assert property (disable iff (!checking) done_valid |-> out_r == '0 && !ar_valid && !req_active);

endmodule

bind tdbs_cube_fv tdbs_cube_fv_sva u_sva (.*);
