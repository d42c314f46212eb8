// =============================================================================
// tdbs_ctl.sv : register file, frame sequencer and records
// =============================================================================

module tdbs_ctl
  import tdbs_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic          [     TIME_W-1:0] i_time_ns,
    input  logic                            i_s_axil_awvalid,
    output logic                            o_s_axil_awready,
    input  logic          [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic          [            2:0] i_s_axil_awprot,
    input  logic                            i_s_axil_wvalid,
    output logic                            o_s_axil_wready,
    input  logic          [AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic          [            3:0] i_s_axil_wstrb,
    output logic                            o_s_axil_bvalid,
    input  logic                            i_s_axil_bready,
    output logic          [            1:0] o_s_axil_bresp,
    input  logic                            i_s_axil_arvalid,
    output logic                            o_s_axil_arready,
    input  logic          [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input  logic          [            2:0] i_s_axil_arprot,
    output logic                            o_s_axil_rvalid,
    input  logic                            i_s_axil_rready,
    output logic          [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic          [            1:0] o_s_axil_rresp,
    output logic                            o_irq,
    output ctx_t          [    NUM_CTX-1:0] o_ctx,
    output logic                            o_tbl_wr_valid,
    output tbl_wr_t                         o_tbl_wr,
    output logic          [            2:0] o_tbl_refresh_valid,
    output logic          [            2:0] o_tbl_refresh_bank,
    input  logic          [            2:0] i_tbl_refresh_busy,
    output logic          [           31:0] o_can_speed,
    output logic          [     TIME_W-1:0] o_can_speed_ts,
    output logic          [           31:0] o_can_yaw,
    output logic          [     TIME_W-1:0] o_can_yaw_ts,
    output logic                            o_soft_reset,
    output logic                            o_discard_all,
    output logic          [           23:0] o_fatal_timeout,
    output logic                            o_acq_enable,
    input  logic                            i_chirp_start,
    output cfg_t                            o_next_cfg,
    output logic                            o_start_ok,
    output logic          [      TAG_W-1:0] o_start_tag,
    input  logic                            i_frame_start,
    output logic                            o_acq_drop,
    input  logic                            i_overflow_valid,
    input  logic          [      TAG_W-1:0] i_overflow_tag,
    input  logic                            i_frame_end_valid,
    input  acq_stat_t                       i_frame_end_stat,
    input  logic                            i_acquiring,
    input  logic                            i_itfm_valid,
    input  logic          [      TAG_W-1:0] i_itfm_tag,
    input  logic          [           15:0] i_itfm_count,
    input  logic                            i_rfft_sat_valid,
    input  logic          [      TAG_W-1:0] i_rfft_sat_tag,
    input  logic          [           15:0] i_rfft_sat_count,
    input  logic                            i_cube_done_valid,
    input  logic          [      TAG_W-1:0] i_cube_done_tag,
    input  logic                            i_cube_done_err,
    output logic                            o_p1_start_valid,
    output logic          [      TAG_W-1:0] o_p1_start_tag,
    output logic                            o_p1_flush,
    input  logic                            i_rd_done_valid,
    input  logic          [      TAG_W-1:0] i_rd_done_tag,
    input  logic                            i_rd_done_err,
    input  logic                            i_dfft_sat_valid,
    input  logic          [      TAG_W-1:0] i_dfft_sat_tag,
    input  logic          [           15:0] i_dfft_sat_count,
    input  logic                            i_cfar_stat_valid,
    input  p1_stat_t                        i_cfar_stat,
    input  logic                            i_p1_done_valid,
    input  logic          [      TAG_W-1:0] i_p1_done_tag,
    input  logic                            i_p1_done_err,
    input  logic                            i_p1_idle,
    output logic                            o_ego_start_valid,
    output logic          [      TAG_W-1:0] o_ego_start_tag,
    output logic          [     TIME_W-1:0] o_ego_time,
    input  logic                            i_ego_valid,
    input  ego_t                            i_ego,
    input  logic                            i_ego_idle,
    output logic                            o_p2_start_valid,
    output logic          [      TAG_W-1:0] o_p2_start_tag,
    output logic                            o_p2_flush,
    output logic                            o_grid_restart,
    output logic          [     TIME_W-1:0] o_frame_time,
    input  logic                            i_p2_done_valid,
    input  logic          [      TAG_W-1:0] i_p2_done_tag,
    input  p2_stat_t                        i_p2_stat,
    input  logic                            i_p2_done_err,
    input  logic                            i_grid_done_valid,
    input  logic          [      TAG_W-1:0] i_grid_done_tag,
    input  logic                            i_out_done_valid,
    input  logic          [      TAG_W-1:0] i_out_done_tag,
    input  logic                            i_out_done_err,
    input  logic          [ LIST_CAP_W-1:0] i_list_count,
    input  logic          [           15:0] i_list_over,
    input  logic                            i_p2_idle,
    output logic                            o_out_flush,
    output logic          [ AXI_ADDR_W-1:0] o_ring_base,
    output logic                            o_claim_valid,
    output logic          [      TAG_W-1:0] o_claim_tag,
    output logic          [ RING_IDX_W-1:0] o_claim_index,
    input  logic                            i_claim_done_valid,
    input  logic          [      TAG_W-1:0] i_claim_done_tag,
    input  claim_status_e                   i_claim_status,
    output logic                            o_rec_valid,
    input  logic                            i_rec_ready,
    output logic          [ RING_IDX_W-1:0] o_rec_index,
    output record_t                         o_rec,
    input  logic                            i_rec_done_valid,
    input  logic                            i_rec_done_err,
    input  logic                            i_fatal,
    input  logic                            i_dma_idle
);

  localparam int RING_CNT_W = RING_IDX_W + 1;
  localparam int IRQ_W = 6;

  // ===========================================================================
  // Internal connections
  // ===========================================================================
  cfg_t                          staged_cfg;
  logic                          commit_pend;
  logic                          commit_apply;
  logic                          soft_active;
  logic                          soft_clear;
  logic                          hard_reset;
  logic                          ring_error;

  logic         [           2:0] tbl_active;
  logic         [           2:0] tbl_written;
  logic         [           2:0] tbl_staging;
  logic         [           2:0] tbl_refuse;
  logic                          tbl_swap;
  logic                          commit_hold;
  logic                          table_busy;

  logic                          ring_setup;
  logic                          ring_setup_nxt;
  logic         [AXI_ADDR_W-1:0] ring_base_cfg;
  logic         [RING_CNT_W-1:0] ring_size_cfg;
  logic                          doorbell_valid;
  logic         [RING_CNT_W-1:0] doorbell_count;
  logic         [RING_CNT_W-1:0] ring_room;
  logic         [RING_IDX_W-1:0] ring_head;
  logic         [RING_IDX_W-1:0] ring_tail;
  logic         [RING_CNT_W-1:0] ring_count;
  logic                          queue_live;
  logic                          ring_busy;

  logic         [           1:0] desc_avail_nxt;
  logic         [           1:0] queue_full_nxt;
  logic         [           1:0] run_busy_nxt;
  logic                          start_valid;
  logic                          start_take;
  logic                          start_queue;
  logic                          start_run;
  logic                          plan_take;
  logic                          plan_queue;
  logic                          plan_run;
  logic         [     SEQ_W-1:0] start_seq;
  drop_reason_e                  start_reason;
  logic         [    TIME_W-1:0] start_time;

  ctx_t         [   NUM_CTX-1:0] ctx;
  record_t      [   NUM_CTX-1:0] ctx_rec;
  logic         [   NUM_CTX-1:0] ctx_ready;
  logic                          ctx_free_valid;
  logic         [     TAG_W-1:0] ctx_free_tag;

  logic         [          31:0] frame_count;
  logic         [          31:0] drop_count;
  logic                          processing;
  logic         [           2:0] live_count;
  logic                          desc_error;
  logic                          seq_ring_err_valid;
  logic         [           8:0] seq_ring_err_info;
  logic                          rec_ring_err_valid;
  logic         [           8:0] rec_ring_err_info;
  logic                          irq_frame;
  logic                          irq_drop;
  logic         [     IRQ_W-1:0] irq_set;

  // Chirp starts are counted a cycle late, where ingest judges them
  logic                          chirp_start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) chirp_start_r <= 1'b0;
    else chirp_start_r <= i_chirp_start;
  end

  assign ring_busy = (live_count != '0) || queue_live || i_frame_start;
  assign irq_set   = {3'b000, desc_error, irq_drop, irq_frame};
  assign o_ctx     = ctx;

  // ===========================================================================
  // Register file
  // ===========================================================================
  tdbs_ctl_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_axil_awvalid(i_s_axil_awvalid),
      .o_s_axil_awready(o_s_axil_awready),
      .i_s_axil_awaddr (i_s_axil_awaddr),
      .i_s_axil_awprot (i_s_axil_awprot),
      .i_s_axil_wvalid (i_s_axil_wvalid),
      .o_s_axil_wready (o_s_axil_wready),
      .i_s_axil_wdata  (i_s_axil_wdata),
      .i_s_axil_wstrb  (i_s_axil_wstrb),
      .o_s_axil_bvalid (o_s_axil_bvalid),
      .i_s_axil_bready (i_s_axil_bready),
      .o_s_axil_bresp  (o_s_axil_bresp),
      .i_s_axil_arvalid(i_s_axil_arvalid),
      .o_s_axil_arready(o_s_axil_arready),
      .i_s_axil_araddr (i_s_axil_araddr),
      .i_s_axil_arprot (i_s_axil_arprot),
      .o_s_axil_rvalid (o_s_axil_rvalid),
      .i_s_axil_rready (i_s_axil_rready),
      .o_s_axil_rdata  (o_s_axil_rdata),
      .o_s_axil_rresp  (o_s_axil_rresp),
      .o_staged_cfg    (staged_cfg),
      .o_commit_pend   (commit_pend),
      .i_commit_apply  (commit_apply),
      .o_acq_enable    (o_acq_enable),
      .o_fatal_timeout (o_fatal_timeout),
      .o_can_speed     (o_can_speed),
      .o_can_speed_ts  (o_can_speed_ts),
      .o_can_yaw       (o_can_yaw),
      .o_can_yaw_ts    (o_can_yaw_ts),
      .i_tbl_refuse    (tbl_refuse),
      .i_tbl_staging   (tbl_staging),
      .o_tbl_wr_valid  (o_tbl_wr_valid),
      .o_tbl_wr        (o_tbl_wr),
      .o_ring_setup    (ring_setup),
      .o_ring_setup_nxt(ring_setup_nxt),
      .o_ring_base     (ring_base_cfg),
      .o_ring_size     (ring_size_cfg),
      .o_doorbell_valid(doorbell_valid),
      .o_doorbell_count(doorbell_count),
      .i_ring_room     (ring_room),
      .i_ring_busy     (ring_busy),
      .i_ring_head     (ring_head),
      .i_ring_tail     (ring_tail),
      .i_ring_count    (ring_count),
      .i_fatal         (i_fatal),
      .i_ring_err_valid(seq_ring_err_valid || rec_ring_err_valid),
      .i_ring_err_info (seq_ring_err_valid ? seq_ring_err_info : rec_ring_err_info),
      .o_ring_error    (ring_error),
      .i_drain_idle    (i_dma_idle && i_p1_idle && i_ego_idle && i_p2_idle),
      .o_soft_active   (soft_active),
      .o_soft_clear    (soft_clear),
      .o_hard_reset    (hard_reset),
      .i_table_busy    (table_busy),
      .i_acquiring     (i_acquiring),
      .i_processing    (processing),
      .i_live_count    (live_count),
      .i_chirp_start   (chirp_start_r),
      .i_frame_count   (frame_count),
      .i_drop_count    (drop_count),
      .i_irq_set       (irq_set),
      .o_irq           (o_irq)
  );

  assign o_soft_reset  = soft_active;
  assign o_discard_all = hard_reset;

  // ===========================================================================
  // Table banks
  // ===========================================================================
  tdbs_ctl_tbl u_tbl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tbl_wr_valid (o_tbl_wr_valid),
      .i_tbl_wr_sel   (o_tbl_wr.sel),
      .i_swap         (tbl_swap),
      .i_ctx          (ctx),
      .i_soft_active  (soft_active),
      .i_refresh_busy (i_tbl_refresh_busy),
      .o_active       (tbl_active),
      .o_written      (tbl_written),
      .o_staging      (tbl_staging),
      .o_refuse       (tbl_refuse),
      .o_commit_hold  (commit_hold),
      .o_busy         (table_busy),
      .o_refresh_valid(o_tbl_refresh_valid),
      .o_refresh_bank (o_tbl_refresh_bank)
  );

  // ===========================================================================
  // Frame sequencer
  // ===========================================================================
  tdbs_ctl_seq u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_time_ns         (i_time_ns),
      .i_staged_cfg      (staged_cfg),
      .i_commit_pend     (commit_pend),
      .i_commit_hold     (commit_hold),
      .o_commit_apply    (commit_apply),
      .i_tbl_active      (tbl_active),
      .i_tbl_written     (tbl_written),
      .o_tbl_swap        (tbl_swap),
      .i_ring_setup_nxt  (ring_setup_nxt),
      .i_desc_avail_nxt  (desc_avail_nxt),
      .i_queue_full_nxt  (queue_full_nxt),
      .i_run_busy_nxt    (run_busy_nxt),
      .i_ring_head       (ring_head),
      .o_next_cfg        (o_next_cfg),
      .o_start_ok        (o_start_ok),
      .o_start_tag       (o_start_tag),
      .i_frame_start     (i_frame_start),
      .o_start_valid     (start_valid),
      .o_start_take      (start_take),
      .o_start_queue     (start_queue),
      .o_start_run       (start_run),
      .o_plan_take       (plan_take),
      .o_plan_queue      (plan_queue),
      .o_plan_run        (plan_run),
      .o_start_seq       (start_seq),
      .o_start_reason    (start_reason),
      .o_start_time      (start_time),
      .o_ctx             (ctx),
      .o_ctx_rec         (ctx_rec),
      .o_ctx_ready       (ctx_ready),
      .i_ctx_free_valid  (ctx_free_valid),
      .i_ctx_free_tag    (ctx_free_tag),
      .o_acq_drop        (o_acq_drop),
      .i_overflow_valid  (i_overflow_valid),
      .i_overflow_tag    (i_overflow_tag),
      .i_frame_end_valid (i_frame_end_valid),
      .i_frame_end_stat  (i_frame_end_stat),
      .i_itfm_valid      (i_itfm_valid),
      .i_itfm_tag        (i_itfm_tag),
      .i_itfm_count      (i_itfm_count),
      .i_rfft_sat_valid  (i_rfft_sat_valid),
      .i_rfft_sat_tag    (i_rfft_sat_tag),
      .i_rfft_sat_count  (i_rfft_sat_count),
      .i_cube_done_valid (i_cube_done_valid),
      .i_cube_done_tag   (i_cube_done_tag),
      .i_cube_done_err   (i_cube_done_err),
      .o_claim_valid     (o_claim_valid),
      .o_claim_tag       (o_claim_tag),
      .o_claim_index     (o_claim_index),
      .i_claim_done_valid(i_claim_done_valid),
      .i_claim_done_tag  (i_claim_done_tag),
      .i_claim_status    (i_claim_status),
      .o_p1_start_valid  (o_p1_start_valid),
      .o_p1_start_tag    (o_p1_start_tag),
      .o_p1_flush        (o_p1_flush),
      .i_rd_done_valid   (i_rd_done_valid),
      .i_rd_done_tag     (i_rd_done_tag),
      .i_rd_done_err     (i_rd_done_err),
      .i_dfft_sat_valid  (i_dfft_sat_valid),
      .i_dfft_sat_tag    (i_dfft_sat_tag),
      .i_dfft_sat_count  (i_dfft_sat_count),
      .i_cfar_stat_valid (i_cfar_stat_valid),
      .i_cfar_stat       (i_cfar_stat),
      .i_p1_done_valid   (i_p1_done_valid),
      .i_p1_done_tag     (i_p1_done_tag),
      .i_p1_done_err     (i_p1_done_err),
      .i_p1_idle         (i_p1_idle),
      .o_ego_start_valid (o_ego_start_valid),
      .o_ego_start_tag   (o_ego_start_tag),
      .o_ego_time        (o_ego_time),
      .i_ego_valid       (i_ego_valid),
      .i_ego             (i_ego),
      .i_ego_idle        (i_ego_idle),
      .o_p2_start_valid  (o_p2_start_valid),
      .o_p2_start_tag    (o_p2_start_tag),
      .o_p2_flush        (o_p2_flush),
      .o_grid_restart    (o_grid_restart),
      .o_frame_time      (o_frame_time),
      .i_p2_done_valid   (i_p2_done_valid),
      .i_p2_done_tag     (i_p2_done_tag),
      .i_p2_stat         (i_p2_stat),
      .i_p2_done_err     (i_p2_done_err),
      .i_grid_done_valid (i_grid_done_valid),
      .i_grid_done_tag   (i_grid_done_tag),
      .i_out_done_valid  (i_out_done_valid),
      .i_out_done_tag    (i_out_done_tag),
      .i_out_done_err    (i_out_done_err),
      .i_list_count      (i_list_count),
      .i_list_over       (i_list_over),
      .i_p2_idle         (i_p2_idle),
      .i_dma_idle        (i_dma_idle),
      .o_out_flush       (o_out_flush),
      .i_soft_active     (soft_active),
      .i_soft_clear      (soft_clear),
      .o_frame_count     (frame_count),
      .o_drop_count      (drop_count),
      .o_processing      (processing),
      .o_live_count      (live_count),
      .o_desc_error      (desc_error),
      .o_ring_err_valid  (seq_ring_err_valid),
      .o_ring_err_info   (seq_ring_err_info)
  );

  // ===========================================================================
  // Descriptor ring and records
  // ===========================================================================
  tdbs_ctl_recq u_recq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ring_setup    (ring_setup),
      .i_ring_base_cfg (ring_base_cfg),
      .i_ring_size_cfg (ring_size_cfg),
      .i_doorbell_valid(doorbell_valid),
      .i_doorbell_count(doorbell_count),
      .o_ring_base     (o_ring_base),
      .o_head          (ring_head),
      .o_tail          (ring_tail),
      .o_count         (ring_count),
      .o_room          (ring_room),
      .o_queue_live    (queue_live),
      .i_start_valid   (start_valid),
      .i_start_take    (start_take),
      .i_start_queue   (start_queue),
      .i_start_run     (start_run),
      .i_start_seq     (start_seq),
      .i_start_reason  (start_reason),
      .i_start_time    (start_time),
      .i_plan_take     (plan_take),
      .i_plan_queue    (plan_queue),
      .i_plan_run      (plan_run),
      .o_desc_avail_nxt(desc_avail_nxt),
      .o_queue_full_nxt(queue_full_nxt),
      .o_run_busy_nxt  (run_busy_nxt),
      .i_ctx           (ctx),
      .i_ctx_rec       (ctx_rec),
      .i_ctx_ready     (ctx_ready),
      .o_ctx_free_valid(ctx_free_valid),
      .o_ctx_free_tag  (ctx_free_tag),
      .o_rec_valid     (o_rec_valid),
      .i_rec_ready     (i_rec_ready),
      .o_rec_index     (o_rec_index),
      .o_rec           (o_rec),
      .i_rec_done_valid(i_rec_done_valid),
      .i_rec_done_err  (i_rec_done_err),
      .i_ring_error    (ring_error),
      .i_soft_active   (soft_active),
      .i_soft_clear    (soft_clear),
      .o_irq_frame     (irq_frame),
      .o_irq_drop      (irq_drop),
      .o_ring_err_valid(rec_ring_err_valid),
      .o_ring_err_info (rec_ring_err_info)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // ingest decides a start with the enable of the cycle before its pulse
  a_start_when_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_start |-> o_acq_enable || $past(
      o_acq_enable
  ));
  a_ctx_valid_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_rec_valid |-> !soft_active && !ring_error);
  a_live_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) live_count <= 3'(NUM_CTX));
`endif

endmodule
