// =============================================================================
// tdbs_ctl_fv_sva.sv : ctl harness properties as concurrent SVA
// =============================================================================

module tdbs_ctl_fv_sva
  import tdbs_pkg::*;
#(
    parameter  int RING_MAX   = 4,
    parameter  bit BOUNDED    = 1'b0,
    parameter  int LIVE_BOUND = 64,
    localparam int RING_CNT_W = RING_IDX_W + 1,
    localparam int SLOT_W     = $clog2(RING_MAX),
    localparam int LIVE_W     = $clog2(LIVE_BOUND + 2)
) (
    input logic                     i_clk,
    input logic                     checking,
    input logic                     claim_now,
    input logic    [RING_IDX_W-1:0] ring_head,
    input logic    [RING_IDX_W-1:0] ring_tail,
    input logic    [RING_CNT_W-1:0] ring_count,
    input logic    [  RING_MAX-1:0] given_r,
    input logic    [  RING_MAX-1:0] claimed_r,
    input logic    [RING_CNT_W-1:0] claimed_count,
    input logic    [RING_CNT_W-1:0] given_count,
    input logic    [RING_CNT_W-1:0] size_r,
    input logic    [RING_IDX_W-1:0] exp_tail_r,
    input logic    [     SEQ_W-1:0] exp_seq_r,
    input logic                     ret_ok,
    input logic    [RING_IDX_W-1:0] rec_idx_r,
    input logic                     claim_valid,
    input logic    [RING_IDX_W-1:0] claim_index,
    input logic                     rec_valid,
    input logic                     rec_take,
    input logic    [RING_IDX_W-1:0] rec_index,
    input record_t                  rec,
    input logic                     bell_over,
    input logic                     setup_ok,
    input logic                     soft_active,
    input logic                     frame_start,
    input logic                     start_ok,
    input logic    [     TAG_W-1:0] start_tag,
    input cfg_t                     next_cfg,
    input cfg_t                     staged_cfg,
    input cfg_t                     committed_r,
    input logic    [           2:0] com_bank_r,
    input logic    [           2:0] apply_bank,
    input logic                     applied,
    input logic                     commit_pend,
    input logic                     commit_again,
    input logic                     wr_fire,
    input logic                     wr_staged,
    input logic                     wr_table,
    input logic                     bvalid,
    input logic    [           1:0] bresp,
    input logic                     tbl_wr_valid,
    input logic                     table_clash,
    input ctx_t    [   NUM_CTX-1:0] ctx,
    input logic                     watch_r,
    input logic    [    LIVE_W-1:0] watch_age_r
);

  default clocking @(posedge i_clk);
  endclocking

  // ===========================================================================
  // Descriptor ownership and ring order
  // ===========================================================================
  a_claim_given :
  assert property (disable iff (!checking)
                   claim_now |-> ring_head < RING_IDX_W'(size_r) &&
                   given_r[ring_head[SLOT_W-1:0]] && !claimed_r[ring_head[SLOT_W-1:0]]);
  a_return_claimed :
  assert property (disable iff (!checking)
                   ret_ok |-> rec_idx_r < RING_IDX_W'(RING_MAX) && claimed_r[rec_idx_r[SLOT_W-1:0]]);
  a_claim_read_owned :
  assert property (disable iff (!checking)
                   claim_valid |-> claim_index < RING_IDX_W'(RING_MAX) &&
                   claimed_r[claim_index[SLOT_W-1:0]]);
  a_record_owned :
  assert property (disable iff (!checking)
                   rec_valid |-> rec_index < RING_IDX_W'(RING_MAX) && claimed_r[rec_index[SLOT_W-1:0]]);
  a_record_order :
  assert property (disable iff (!checking)
                   rec_take |-> rec_index == exp_tail_r && rec.seq == exp_seq_r);
  a_return_order :
  assert property (disable iff (!checking) ret_ok |-> rec_idx_r == exp_tail_r);
  a_tail_shadow :
  assert property (disable iff (!checking) ring_tail == exp_tail_r);
  a_ring_bound :
  assert property (disable iff (!checking) ring_count + claimed_count <= size_r);
  a_count_given :
  assert property (disable iff (!checking) ring_count == given_count);
  a_doorbell_room :
  assert property (disable iff (!checking) !bell_over);
  a_setup_unclaimed :
  assert property (disable iff (!checking) setup_ok |-> claimed_r == '0);
  a_no_record_in_soft :
  assert property (disable iff (!checking) rec_take |-> !soft_active);

  // ===========================================================================
  // Shadow-register atomicity
  // ===========================================================================
  a_start_whole_set :
  assert property (disable iff (!checking)
                   frame_start |-> next_cfg == (applied ? staged_cfg : committed_r));
  a_apply_at_start :
  assert property (disable iff (!checking) applied |-> frame_start && commit_pend);
  a_commit_kept :
  assert property (disable iff (!checking) commit_pend && !applied |=> commit_pend);
  a_commit_cleared :
  assert property (disable iff (!checking) applied |=> !commit_pend || commit_again);
  a_start_banks :
  assert property (disable iff (!checking) frame_start && start_ok |=> {ctx[$past(
      start_tag
  )].cal_bank, ctx[$past(
      start_tag
  )].dwin_bank, ctx[$past(
      start_tag
  )].rwin_bank} == $past(
      applied ? apply_bank : com_bank_r
  ));
  a_ctx_takes_set :
  assert property (disable iff (!checking) frame_start && start_ok |=> ctx[$past(
      start_tag
  )].valid && ctx[$past(
      start_tag
  )].cfg == $past(
      next_cfg
  ));
  for (genvar i = 0; i < NUM_CTX; i++) begin : g_ctx
    a_ctx_stable :
    assert property (disable iff (!checking) ctx[i].valid ##1 ctx[i].valid |-> $stable(ctx[i]));
  end
  a_staged_frozen :
  assert property (disable iff (!checking) commit_pend |=> $stable(staged_cfg));
  a_staged_refused :
  assert property (disable iff (!checking)
                   wr_fire && wr_staged && commit_pend |=> bvalid && bresp == RESP_SLVERR);
  a_table_refused :
  assert property (disable iff (!checking)
                   wr_fire && wr_table && commit_pend |=>
                   bvalid && bresp == RESP_SLVERR && !tbl_wr_valid);
  a_table_bank_free :
  assert property (disable iff (!checking) tbl_wr_valid |-> !table_clash);

  // ===========================================================================
  // Bounded record latency
  // ===========================================================================
  if (BOUNDED) begin : g_live
    a_record_requested :
    assert property (disable iff (!checking) watch_r |-> watch_age_r <= LIVE_W'(LIVE_BOUND));
  end

endmodule

bind tdbs_ctl_fv tdbs_ctl_fv_sva #(
    .RING_MAX  (RING_MAX),
    .BOUNDED   (BOUNDED),
    .LIVE_BOUND(LIVE_BOUND)
) u_sva (.*);
