// =============================================================================
// tdbs_ctl_seq.sv : frame start, context file and stage sequencer
// =============================================================================

module tdbs_ctl_seq
  import tdbs_pkg::*;
#(
    localparam int NUM_TBL = 3,
    localparam int NUM_BUF = 2,
    localparam int WD_W    = 24
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic          [    TIME_W-1:0] i_time_ns,
    // Configuration and banks
    input  cfg_t                           i_staged_cfg,
    input  logic                           i_commit_pend,
    input  logic                           i_commit_hold,
    output logic                           o_commit_apply,
    input  logic          [   NUM_TBL-1:0] i_tbl_active,
    input  logic          [   NUM_TBL-1:0] i_tbl_written,
    output logic                           o_tbl_swap,
    // Descriptor availability
    input  logic                           i_ring_setup_nxt,
    input  logic          [           1:0] i_desc_avail_nxt,
    input  logic          [           1:0] i_queue_full_nxt,
    input  logic          [           1:0] i_run_busy_nxt,
    input  logic          [RING_IDX_W-1:0] i_ring_head,
    // Frame start
    output cfg_t                           o_next_cfg,
    output logic                           o_start_ok,
    output logic          [     TAG_W-1:0] o_start_tag,
    input  logic                           i_frame_start,
    output logic                           o_start_valid,
    output logic                           o_start_take,
    output logic                           o_start_queue,
    output logic                           o_start_run,
    output logic                           o_plan_take,
    output logic                           o_plan_queue,
    output logic                           o_plan_run,
    output logic          [     SEQ_W-1:0] o_start_seq,
    output drop_reason_e                   o_start_reason,
    output logic          [    TIME_W-1:0] o_start_time,
    // Context file
    output ctx_t          [   NUM_CTX-1:0] o_ctx,
    output record_t       [   NUM_CTX-1:0] o_ctx_rec,
    output logic          [   NUM_CTX-1:0] o_ctx_ready,
    input  logic                           i_ctx_free_valid,
    input  logic          [     TAG_W-1:0] i_ctx_free_tag,
    // Acquisition
    output logic                           o_acq_drop,
    input  logic                           i_overflow_valid,
    input  logic          [     TAG_W-1:0] i_overflow_tag,
    input  logic                           i_frame_end_valid,
    input  acq_stat_t                      i_frame_end_stat,
    input  logic                           i_itfm_valid,
    input  logic          [     TAG_W-1:0] i_itfm_tag,
    input  logic          [          15:0] i_itfm_count,
    input  logic                           i_rfft_sat_valid,
    input  logic          [     TAG_W-1:0] i_rfft_sat_tag,
    input  logic          [          15:0] i_rfft_sat_count,
    input  logic                           i_cube_done_valid,
    input  logic          [     TAG_W-1:0] i_cube_done_tag,
    input  logic                           i_cube_done_err,
    // Descriptor claim
    output logic                           o_claim_valid,
    output logic          [     TAG_W-1:0] o_claim_tag,
    output logic          [RING_IDX_W-1:0] o_claim_index,
    input  logic                           i_claim_done_valid,
    input  logic          [     TAG_W-1:0] i_claim_done_tag,
    input  claim_status_e                  i_claim_status,
    // Pass 1
    output logic                           o_p1_start_valid,
    output logic          [     TAG_W-1:0] o_p1_start_tag,
    output logic                           o_p1_flush,
    input  logic                           i_rd_done_valid,
    input  logic          [     TAG_W-1:0] i_rd_done_tag,
    input  logic                           i_rd_done_err,
    input  logic                           i_dfft_sat_valid,
    input  logic          [     TAG_W-1:0] i_dfft_sat_tag,
    input  logic          [          15:0] i_dfft_sat_count,
    input  logic                           i_cfar_stat_valid,
    input  p1_stat_t                       i_cfar_stat,
    input  logic                           i_p1_done_valid,
    input  logic          [     TAG_W-1:0] i_p1_done_tag,
    input  logic                           i_p1_done_err,
    input  logic                           i_p1_idle,
    // Ego
    output logic                           o_ego_start_valid,
    output logic          [     TAG_W-1:0] o_ego_start_tag,
    output logic          [    TIME_W-1:0] o_ego_time,
    input  logic                           i_ego_valid,
    input  ego_t                           i_ego,
    input  logic                           i_ego_idle,
    // Pass 2 and output
    output logic                           o_p2_start_valid,
    output logic          [     TAG_W-1:0] o_p2_start_tag,
    output logic                           o_p2_flush,
    output logic                           o_grid_restart,
    output logic          [    TIME_W-1:0] o_frame_time,
    input  logic                           i_p2_done_valid,
    input  logic          [     TAG_W-1:0] i_p2_done_tag,
    input  p2_stat_t                       i_p2_stat,
    input  logic                           i_p2_done_err,
    input  logic                           i_grid_done_valid,
    input  logic          [     TAG_W-1:0] i_grid_done_tag,
    input  logic                           i_out_done_valid,
    input  logic          [     TAG_W-1:0] i_out_done_tag,
    input  logic                           i_out_done_err,
    input  logic          [LIST_CAP_W-1:0] i_list_count,
    input  logic          [          15:0] i_list_over,
    input  logic                           i_p2_idle,
    input  logic                           i_dma_idle,
    output logic                           o_out_flush,
    // Soft reset
    input  logic                           i_soft_active,
    input  logic                           i_soft_clear,
    // Status
    output logic          [          31:0] o_frame_count,
    output logic          [          31:0] o_drop_count,
    output logic                           o_processing,
    output logic          [           2:0] o_live_count,
    output logic                           o_desc_error,
    output logic                           o_ring_err_valid,
    output logic          [           8:0] o_ring_err_info
);

  // Health word bits of the CAN freshness
  localparam int HEALTH_SPEED_FRESH = 2;
  localparam int HEALTH_YAW_FRESH = 3;
  // ===========================================================================
  // Configuration check
  // ===========================================================================
  // Only the fields with a legal range are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic cfg_legal(input cfg_t cfg);
    return (cfg.n_samples >= NS_W'(MIN_NS)) && (cfg.n_samples <= NS_W'(MAX_NS)) &&
        (cfg.n_loops >= NL_W'(MIN_NL)) && (cfg.n_loops <= NL_W'(MAX_NL)) && (cfg.n_tx != '0) &&
        (cfg.cube_base0[7:0] == '0) && (cfg.cube_base1[7:0] == '0) &&
        (cfg.cmap_base[7:0] == '0) && (cfg.chirp_gap >= 24'd16) && (cfg.cfar_rank != '0) &&
        (cfg.cfar_rank <= 5'd24) && (cfg.sat_weight <= 16'h8000);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [LOG2N_W-1:0] log2_range(input logic [NS_W-1:0] n_samples);
    if (n_samples > NS_W'(256)) return LOG2N_W'(9);
    if (n_samples > NS_W'(128)) return LOG2N_W'(8);
    return LOG2N_W'(7);
  endfunction

  function automatic logic [LOG2N_W-1:0] log2_doppler(input logic [NL_W-1:0] n_loops);
    if (n_loops > NL_W'(128)) return LOG2N_W'(8);
    if (n_loops > NL_W'(64)) return LOG2N_W'(7);
    if (n_loops > NL_W'(32)) return LOG2N_W'(6);
    return LOG2N_W'(5);
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================
  ctx_t         [   NUM_CTX-1:0] ctx_r;
  ctx_t         [   NUM_CTX-1:0] ctx_nxt;
  record_t      [   NUM_CTX-1:0] rec_r;
  record_t      [   NUM_CTX-1:0] rec_nxt;
  // Frame start arrives a cycle after its chirp-start beat
  logic         [    TIME_W-1:0] time_prev_r;
  logic         [   NUM_CTX-1:0] acq_open_r;
  logic         [   NUM_CTX-1:0] acq_open_nxt;
  logic         [   NUM_CTX-1:0] cube_done_r;
  logic         [   NUM_CTX-1:0] cube_done_nxt;
  logic         [   NUM_CTX-1:0] claim_done_r;
  logic         [   NUM_CTX-1:0] claim_done_nxt;
  logic         [   NUM_CTX-1:0] buf_held_r;
  logic         [   NUM_CTX-1:0] buf_held_nxt;
  logic         [   NUM_CTX-1:0] p1_started_r;
  logic         [   NUM_CTX-1:0] p1_started_nxt;
  logic         [   NUM_CTX-1:0] proc_done_r;
  logic         [   NUM_CTX-1:0] proc_done_nxt;
  logic         [RING_IDX_W-1:0] desc_index_r    [NUM_CTX];
  logic         [RING_IDX_W-1:0] desc_index_nxt  [NUM_CTX];
  // Acquisition watchdog, from the frame end to the last cube write response
  logic         [      WD_W-1:0] acq_wd_r        [NUM_CTX];
  logic         [      WD_W-1:0] acq_wd_nxt      [NUM_CTX];
  logic         [   NUM_CTX-1:0] acq_wd_on_r;
  logic         [   NUM_CTX-1:0] acq_wd_on_nxt;

  cfg_t                          cur_cfg_r;
  cfg_t                          cur_cfg_nxt;
  logic                          cur_ok_r;
  logic                          cur_ok_nxt;
  logic         [          31:0] frame_count_r;
  logic         [          31:0] frame_count_nxt;
  logic         [          31:0] drop_count_r;
  logic         [          31:0] drop_count_nxt;
  logic         [           3:0] drop_pend_r;
  logic         [           3:0] drop_pend_nxt;

  // Start decision, computed from next-state values and registered
  cfg_t                          dec_cfg_r;
  cfg_t                          dec_cfg_nxt;
  logic                          dec_cfg_ok_r;
  logic                          dec_cfg_ok_nxt;
  logic                          dec_commit_r;
  logic                          dec_commit_nxt;
  logic                          dec_ok_r;
  logic                          dec_ok_nxt;
  logic         [     TAG_W-1:0] dec_tag_r;
  logic         [     TAG_W-1:0] dec_tag_nxt;
  logic                          dec_buf_r;
  logic                          dec_buf_nxt;
  drop_reason_e                  dec_reason_r;
  drop_reason_e                  dec_reason_nxt;
  logic                          dec_take_r;
  logic                          dec_take_nxt;
  logic                          dec_run_r;
  logic                          dec_run_nxt;

  logic                          acq_valid_r;
  logic                          acq_valid_nxt;
  logic         [     TAG_W-1:0] acq_tag_r;
  logic         [     TAG_W-1:0] acq_tag_nxt;
  logic                          acq_drop_r;
  logic                          acq_drop_nxt;
  logic                          claim_valid_r;
  logic         [     TAG_W-1:0] claim_tag_r;
  logic         [RING_IDX_W-1:0] claim_index_r;

  // ===========================================================================
  // Stage machine
  // ===========================================================================
  logic         [     TAG_W-1:0] head_tag;
  logic         [     TAG_W-1:0] proc_tag;
  logic                          proc_busy;
  logic                          fsm_drop;
  drop_reason_e                  fsm_reason;
  logic         [           1:0] fsm_stage;
  logic                          fsm_finish;
  logic                          fsm_release;
  logic                          fsm_p1_start;
  logic                          fsm_ego_take;
  logic                          out_hit;
  logic                          grid_restart;
  logic                          pose_none;
  logic                          pose_restart_r;
  logic                          grid_first_r;
  logic                          grid_first_nxt;
  logic                          grid_start;
  logic                          pose_can;
  logic                          pose_kept;
  logic         [    TIME_W-1:0] ego_time;

  tdbs_ctl_stage #(
      .WD_W(WD_W)
  ) u_stage (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_push           (i_frame_start && dec_ok_r),
      .i_push_tag       (dec_tag_r),
      .i_ctx            (ctx_r),
      .i_rec            (rec_r),
      .i_cube_done      (cube_done_r),
      .i_claim_done     (claim_done_r),
      .i_rd_done_valid  (i_rd_done_valid),
      .i_rd_done_tag    (i_rd_done_tag),
      .i_rd_done_err    (i_rd_done_err),
      .i_p1_done_valid  (i_p1_done_valid),
      .i_p1_done_tag    (i_p1_done_tag),
      .i_p1_done_err    (i_p1_done_err),
      .i_p1_idle        (i_p1_idle),
      .i_ego_valid      (i_ego_valid),
      .i_ego_tag        (i_ego.tag),
      .i_ego_idle       (i_ego_idle),
      .i_p2_done_valid  (i_p2_done_valid),
      .i_p2_done_tag    (i_p2_done_tag),
      .i_p2_done_err    (i_p2_done_err),
      .i_grid_done_valid(i_grid_done_valid),
      .i_grid_done_tag  (i_grid_done_tag),
      .i_out_done_valid (i_out_done_valid),
      .i_out_done_tag   (i_out_done_tag),
      .i_out_done_err   (i_out_done_err),
      .i_p2_idle        (i_p2_idle),
      .i_dma_idle       (i_dma_idle),
      .i_soft_active    (i_soft_active),
      .i_soft_clear     (i_soft_clear),
      .o_head_tag       (head_tag),
      .o_proc_tag       (proc_tag),
      .o_busy           (proc_busy),
      .o_drop           (fsm_drop),
      .o_reason         (fsm_reason),
      .o_stage          (fsm_stage),
      .o_finish         (fsm_finish),
      .o_release        (fsm_release),
      .o_p1_start       (fsm_p1_start),
      .o_ego_take       (fsm_ego_take),
      .o_out_hit        (out_hit),
      .o_grid_restart   (grid_restart),
      .o_p1_start_valid (o_p1_start_valid),
      .o_p1_flush       (o_p1_flush),
      .o_ego_start_valid(o_ego_start_valid),
      .o_ego_time       (ego_time),
      .o_p2_start_valid (o_p2_start_valid),
      .o_p2_flush       (o_p2_flush)
  );

  // ===========================================================================
  // Grid start
  // ===========================================================================
  // The ego result is taken in the cycle before the pass-2 start, so the
  // restart is registered to meet that start.
  assign pose_none = i_ego.pose_src == POSE_NONE;

  // The grid starts on its first pass after a reset, as the grid unit does
  // itself. Frames dropped before their ego result never begin a pass.
  always_comb begin
    grid_first_nxt = grid_first_r;
    if (o_p2_start_valid) grid_first_nxt = 1'b0;
    if (i_soft_active) grid_first_nxt = 1'b1;
  end

  // The pose advances only on a pass that does not start the grid
  assign grid_start = grid_first_r || grid_restart || pose_none;
  assign pose_can   = (i_ego.pose_src == POSE_CAN) && !grid_start;
  assign pose_kept  = (i_ego.pose_src == POSE_KEPT) && !grid_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pose_restart_r <= 1'b0;
      grid_first_r   <= 1'b1;
    end else begin
      pose_restart_r <= fsm_ego_take && pose_none;
      grid_first_r   <= grid_first_nxt;
    end
  end

  // ===========================================================================
  // Context events
  // ===========================================================================
  logic [NUM_CTX-1:0] drop_now;
  logic [NUM_CTX-1:0] alloc_now;
  logic [NUM_CTX-1:0] free_now;
  logic [NUM_CTX-1:0] release_now;
  logic [        3:0] drops_this_cycle;
  logic [NUM_CTX-1:0] kept_valid;
  logic [NUM_CTX-1:0] kept_held        [2];
  logic [NUM_CTX-1:0] kept_buf;
  logic               start_drop;
  logic               desc_error;
  logic               ring_err;
  logic [        8:0] ring_err_info;

  always_comb begin
    ctx_nxt        = ctx_r;
    rec_nxt        = rec_r;
    acq_open_nxt   = acq_open_r;
    cube_done_nxt  = cube_done_r;
    claim_done_nxt = claim_done_r;
    buf_held_nxt   = buf_held_r;
    p1_started_nxt = p1_started_r;
    proc_done_nxt  = proc_done_r;
    desc_index_nxt = desc_index_r;
    acq_wd_on_nxt  = acq_wd_on_r;
    drop_now       = '0;
    alloc_now      = '0;
    free_now       = '0;
    release_now    = '0;

    for (int i = 0; i < NUM_CTX; i++) begin
      logic               live;
      logic               was_dropped;
      logic               frame_end_hit;
      logic               overflow_hit;
      logic               cube_hit;
      logic               claim_hit;
      logic               proc_hit;
      drop_reason_e       reason;
      drop_reason_e       other_reason;
      logic               other_drop;
      logic         [1:0] stage;

      live = ctx_r[i].valid && !i_soft_active;
      was_dropped = rec_r[i].dropped;
      frame_end_hit = live && i_frame_end_valid && (i_frame_end_stat.tag == TAG_W'(i)) &&
          acq_open_r[i];
      overflow_hit = live && i_overflow_valid && (i_overflow_tag == TAG_W'(i)) && !cube_done_r[i];
      cube_hit = live && i_cube_done_valid && (i_cube_done_tag == TAG_W'(i)) && !cube_done_r[i];
      claim_hit = live && i_claim_done_valid && (i_claim_done_tag == TAG_W'(i)) && !claim_done_r[i];
      proc_hit = live && (proc_tag == TAG_W'(i)) && proc_busy;
      reason = DROP_NONE;
      stage = STAGE_ACQ;
      acq_wd_nxt[i] = (acq_wd_r[i] != '0) ? acq_wd_r[i] - 1'b1 : '0;

      // Acquisition report
      if (frame_end_hit) begin
        acq_open_nxt[i]                  = 1'b0;
        rec_nxt[i].t_last                = i_frame_end_stat.t_last;
        rec_nxt[i].missing               = i_frame_end_stat.missing;
        rec_nxt[i].crc                   = i_frame_end_stat.crc;
        rec_nxt[i].short_long            = i_frame_end_stat.short_long;
        rec_nxt[i].duplicate             = i_frame_end_stat.duplicate;
        rec_nxt[i].sat_rx                = i_frame_end_stat.sat_rx;
        rec_nxt[i].quality[Q_CRC]        = i_frame_end_stat.crc != '0;
        rec_nxt[i].quality[Q_SHORT_LONG] = i_frame_end_stat.short_long != '0;
        rec_nxt[i].quality[Q_MISSING]    = i_frame_end_stat.missing != '0;
        rec_nxt[i].quality[Q_DUPLICATE]  = i_frame_end_stat.duplicate != '0;
        rec_nxt[i].quality[Q_SATURATION] = i_frame_end_stat.sat_rx != '0;
        if (i_frame_end_stat.drop_missing) reason = DROP_MISSING;
      end
      if (overflow_hit) reason = DROP_INPUT_OVERFLOW;

      // The range counts come behind the FRAME_END token, after a drop decided
      // at or during acquisition, and the drop record carries them
      if (live && i_itfm_valid && (i_itfm_tag == TAG_W'(i))) begin
        rec_nxt[i].itfm_bursts             = i_itfm_count;
        rec_nxt[i].quality[Q_INTERFERENCE] = i_itfm_count != '0;
      end
      if (live && i_rfft_sat_valid && (i_rfft_sat_tag == TAG_W'(i))) begin
        rec_nxt[i].rfft_sat            = i_rfft_sat_count;
        rec_nxt[i].quality[Q_RFFT_SAT] = i_rfft_sat_count != '0;
      end

      if (cube_hit) begin
        cube_done_nxt[i] = 1'b1;
        if (i_cube_done_err) reason = DROP_AXI_ERROR;
      end

      // Acquisition drain window; the last response wins a tie
      if (frame_end_hit && !was_dropped && !cube_done_r[i]) begin
        acq_wd_on_nxt[i] = 1'b1;
        acq_wd_nxt[i]    = ctx_r[i].cfg.wdog_acq;
      end
      if (live && acq_wd_on_r[i] && !was_dropped && !cube_hit && (acq_wd_r[i] == '0) &&
          (reason == DROP_NONE)) begin
        reason = DROP_WATCHDOG;
      end
      if (!live || cube_hit || was_dropped || (reason != DROP_NONE)) acq_wd_on_nxt[i] = 1'b0;

      // Descriptor claim result
      if (claim_hit) begin
        claim_done_nxt[i] = 1'b1;
        if (i_claim_status != CLAIM_OK) reason = DROP_DESC_ERROR;
      end

      // Processing reports
      other_reason = reason;
      if (proc_hit && !was_dropped) begin
        if (i_dfft_sat_valid && (i_dfft_sat_tag == TAG_W'(i))) begin
          rec_nxt[i].dfft_sat            = i_dfft_sat_count;
          rec_nxt[i].quality[Q_DFFT_SAT] = i_dfft_sat_count != '0;
        end
        if (i_cfar_stat_valid && (i_cfar_stat.tag == TAG_W'(i))) begin
          rec_nxt[i].det_count             = i_cfar_stat.det_count;
          rec_nxt[i].quality[Q_DET_CAPPED] = i_cfar_stat.det_over != '0;
        end
        if (fsm_ego_take) begin
          rec_nxt[i].ego_speed = i_ego.speed;
          rec_nxt[i].ego_heading = i_ego.heading;
          rec_nxt[i].ego_health = i_ego.health;
          rec_nxt[i].quality[Q_EGO_NOT_GOOD] = !i_ego.good;
          rec_nxt[i].quality[Q_SPEED_RANGE] = !i_ego.in_range;
          rec_nxt[i].quality[Q_CAN_STALE] = !i_ego.health[HEALTH_SPEED_FRESH] ||
              !i_ego.health[HEALTH_YAW_FRESH];
          rec_nxt[i].quality[Q_GRID_RESTART] = grid_restart || pose_none;
          rec_nxt[i].quality[Q_POSE_CAN] = pose_can;
          rec_nxt[i].quality[Q_POSE_KEPT] = pose_kept;
        end
        if (out_hit) begin
          rec_nxt[i].list_count             = i_list_count;
          rec_nxt[i].quality[Q_LIST_CAPPED] = (i_list_over != '0) || (i_p2_stat.list_over != '0);
        end
        if (fsm_drop) begin
          reason = fsm_reason;
          stage  = fsm_stage;
        end
      end
      if (proc_hit && fsm_finish) proc_done_nxt[i] = 1'b1;

      // First drop wins
      if (live && !was_dropped && (reason != DROP_NONE)) begin
        drop_now[i]        = 1'b1;
        rec_nxt[i].dropped = 1'b1;
        rec_nxt[i].reason  = reason;
        rec_nxt[i].stage   = (reason == DROP_WATCHDOG) ? stage : STAGE_ACQ;
      end

      // Cube buffer release
      if (buf_held_r[i] && live &&
          ((i_rd_done_valid && (i_rd_done_tag == TAG_W'(i))) || (proc_hit && fsm_release) ||
           (cube_done_nxt[i] && rec_nxt[i].dropped && !p1_started_r[i]))) begin
        release_now[i]  = 1'b1;
        buf_held_nxt[i] = 1'b0;
      end

      // The same release for both values of the stage drop, which comes late,
      // for the start decision. A stage drop always names a reason.
      other_drop = was_dropped || (other_reason != DROP_NONE);
      for (int drop = 0; drop < 2; drop++) begin
        kept_held[drop][i] = buf_held_r[i];
        if (buf_held_r[i] && live &&
            ((i_rd_done_valid && (i_rd_done_tag == TAG_W'(i))) || (proc_hit && fsm_release) ||
             (cube_done_nxt[i] && !p1_started_r[i] &&
              (((drop == 1) && proc_hit) || other_drop)))) begin
          kept_held[drop][i] = 1'b0;
        end
      end

      if (i_ctx_free_valid && (i_ctx_free_tag == TAG_W'(i))) begin
        free_now[i]      = 1'b1;
        ctx_nxt[i].valid = 1'b0;
      end
    end

    if (fsm_p1_start) p1_started_nxt[head_tag] = 1'b1;

    // Context file without a frame start
    for (int i = 0; i < NUM_CTX; i++) begin
      kept_valid[i] = ctx_nxt[i].valid;
      kept_buf[i]   = ctx_nxt[i].cube_buf;
    end

    // New frame
    start_drop = i_frame_start && !dec_ok_r;
    if (i_frame_start && dec_ok_r) begin
      alloc_now[dec_tag_r] = 1'b1;
      ctx_nxt[dec_tag_r].valid = 1'b1;
      ctx_nxt[dec_tag_r].cfg = dec_cfg_r;
      ctx_nxt[dec_tag_r].log2_nr = log2_range(dec_cfg_r.n_samples);
      ctx_nxt[dec_tag_r].log2_nd = log2_doppler(dec_cfg_r.n_loops);
      ctx_nxt[dec_tag_r].cube_buf = dec_buf_r;
      ctx_nxt[dec_tag_r].rwin_bank        = i_tbl_active[TBL_RWIN] ^
          (dec_commit_r && i_tbl_written[TBL_RWIN]);
      ctx_nxt[dec_tag_r].dwin_bank        = i_tbl_active[TBL_DWIN] ^
          (dec_commit_r && i_tbl_written[TBL_DWIN]);
      ctx_nxt[dec_tag_r].cal_bank         = i_tbl_active[TBL_CAL] ^
          (dec_commit_r && i_tbl_written[TBL_CAL]);
      ctx_nxt[dec_tag_r].seq = frame_count_r;
      ctx_nxt[dec_tag_r].t_start = time_prev_r;
      rec_nxt[dec_tag_r] = '0;
      rec_nxt[dec_tag_r].seq = frame_count_r;
      rec_nxt[dec_tag_r].start_kept = 1'b1;
      rec_nxt[dec_tag_r].t_start = time_prev_r;
      acq_open_nxt[dec_tag_r] = 1'b1;
      acq_wd_on_nxt[dec_tag_r] = 1'b0;
      cube_done_nxt[dec_tag_r] = 1'b0;
      claim_done_nxt[dec_tag_r] = 1'b0;
      buf_held_nxt[dec_tag_r] = 1'b1;
      p1_started_nxt[dec_tag_r] = 1'b0;
      proc_done_nxt[dec_tag_r] = 1'b0;
      desc_index_nxt[dec_tag_r] = i_ring_head;
    end

    drops_this_cycle = 4'(start_drop) + 4'(drop_now[0]) + 4'(drop_now[1]) + 4'(drop_now[2]) +
        4'(drop_now[3]);

    cur_cfg_nxt = cur_cfg_r;
    cur_ok_nxt = cur_ok_r;
    frame_count_nxt = frame_count_r + (i_frame_start ? 32'd1 : 32'd0);
    // The drops of a cycle are held a cycle and added on the way out, to keep
    // the 32-bit sum off the paths from the drop reports
    drop_pend_nxt = drops_this_cycle;
    drop_count_nxt = drop_count_r + 32'(drop_pend_r);
    if (i_frame_start && dec_commit_r) begin
      cur_cfg_nxt = dec_cfg_r;
      cur_ok_nxt  = dec_cfg_ok_r;
    end

    if (i_soft_clear) begin
      for (int i = 0; i < NUM_CTX; i++) ctx_nxt[i].valid = 1'b0;
      buf_held_nxt    = '0;
      acq_open_nxt    = '0;
      acq_wd_on_nxt   = '0;
      frame_count_nxt = '0;
      drop_count_nxt  = '0;
      drop_pend_nxt   = '0;
    end
  end

  // Claim errors for the interrupt and RING_ERROR
  always_comb begin
    desc_error    = 1'b0;
    ring_err      = 1'b0;
    ring_err_info = {1'b0, desc_index_r[i_claim_done_tag]};
    if (i_claim_done_valid && ctx_r[i_claim_done_tag].valid && !claim_done_r[i_claim_done_tag] &&
        !i_soft_active) begin
      desc_error = i_claim_status == CLAIM_DESC_ERR;
      ring_err   = i_claim_status == CLAIM_RING_ERR;
    end
  end

  // ===========================================================================
  // Start decision for the next cycle
  // ===========================================================================
  typedef struct packed {
    logic         cfg_ok;
    logic         ok;
    drop_reason_e reason;
    logic         take;
    logic         run;
  } start_dec_t;

  // The frame start, an accepted RING_SETUP, a commit, a stage drop and the
  // room they leave come late in the cycle, so the outcome is made for every
  // value of them and they pick one last. The outcomes are kept as nets,
  // because the mapper would otherwise fold the late selects back into the
  // decision logic.
  (* keep *)
  start_dec_t                 dec_case    [2] [2] [2][2];
  start_dec_t                 dec_pick;
  logic         [NUM_CTX-1:0] case_valid;
  logic         [NUM_CTX-1:0] case_held;
  logic         [NUM_CTX-1:0] case_buf;
  logic         [NUM_BUF-1:0] buf_busy    [2] [2];
  logic         [        1:0] ctx_free;
  logic         [  TAG_W-1:0] ctx_free_tag[2];
  logic         [        1:0] ctx_room    [2];
  logic                       staged_ok;
  logic                       case_cfg_ok;
  logic                       case_avail;
  drop_reason_e               case_reason;
  logic                       case_run;

  always_comb begin
    // Context file after this cycle
    for (int start = 0; start < 2; start++) begin
      for (int drop = 0; drop < 2; drop++) begin
        case_valid = kept_valid;
        case_held  = kept_held[drop];
        case_buf   = kept_buf;
        if ((start == 1) && dec_ok_r) begin
          case_valid[dec_tag_r] = 1'b1;
          case_held[dec_tag_r]  = 1'b1;
          case_buf[dec_tag_r]   = dec_buf_r;
        end
        if (i_soft_clear) begin
          case_valid = '0;
          case_held  = '0;
        end

        buf_busy[start][drop] = '0;
        for (int i = 0; i < NUM_CTX; i++) begin
          if (case_valid[i] && case_held[i]) buf_busy[start][drop][case_buf[i]] = 1'b1;
        end

        ctx_free[start]     = 1'b0;
        ctx_free_tag[start] = '0;
        for (int i = NUM_CTX - 1; i >= 0; i--) begin
          if (!case_valid[i]) begin
            ctx_free[start]     = 1'b1;
            ctx_free_tag[start] = TAG_W'(i);
          end
        end
        ctx_room[start][drop] = ctx_free[start] && !(&buf_busy[start][drop]);
      end
    end

    // Outcome
    staged_ok = cfg_legal(i_staged_cfg);
    for (int commit = 0; commit < 2; commit++) begin
      for (int setup = 0; setup < 2; setup++) begin
        for (int start = 0; start < 2; start++) begin
          for (int room = 0; room < 2; room++) begin
            if (commit == 1) case_cfg_ok = staged_ok;
            else if ((start == 1) && dec_commit_r) case_cfg_ok = dec_cfg_ok_r;
            else case_cfg_ok = cur_ok_r;

            // A RING_SETUP accepted now clears the ring next cycle, so a frame
            // starting then must not claim from the old ring
            case_avail = i_desc_avail_nxt[start] && (setup == 0);

            if (!case_cfg_ok) case_reason = DROP_BAD_CONFIG;
            else if (!case_avail) case_reason = DROP_NO_DESCRIPTOR;
            else if (room == 0) case_reason = DROP_BUSY;
            else case_reason = DROP_NONE;

            // While counted records wait, every start joins the count so the
            // count stays a run of consecutive sequence numbers
            case_run = i_run_busy_nxt[start] ||
                ((case_reason != DROP_NONE) && i_queue_full_nxt[start]);
            if (case_run) case_reason = DROP_NO_DESCRIPTOR;

            dec_case[commit][setup][start][room].cfg_ok = case_cfg_ok;
            dec_case[commit][setup][start][room].ok = case_reason == DROP_NONE;
            dec_case[commit][setup][start][room].reason = case_reason;
            dec_case[commit][setup][start][room].take = !case_run &&
                (case_reason != DROP_NO_DESCRIPTOR) && case_avail;
            dec_case[commit][setup][start][room].run = case_run;
          end
        end
      end
    end

    // A chirp start sees COMMIT as it stood in its own cycle, less the commit
    // taken by the frame that starts now
    dec_commit_nxt = i_commit_pend && !(i_frame_start && dec_commit_r) && !i_commit_hold;
    dec_cfg_nxt = dec_commit_nxt ? i_staged_cfg : cur_cfg_nxt;
    dec_pick =
        dec_case[dec_commit_nxt][i_ring_setup_nxt][i_frame_start][ctx_room[i_frame_start][fsm_drop]];
    dec_cfg_ok_nxt = dec_pick.cfg_ok;
    dec_ok_nxt = dec_pick.ok;
    dec_reason_nxt = dec_pick.reason;
    dec_take_nxt = dec_pick.take;
    dec_run_nxt = dec_pick.run;
    dec_tag_nxt = ctx_free_tag[i_frame_start];
    dec_buf_nxt = buf_busy[i_frame_start][fsm_drop][0];
  end

  // ===========================================================================
  // Acquisition drop and claim
  // ===========================================================================
  always_comb begin
    acq_valid_nxt = acq_valid_r;
    acq_tag_nxt   = acq_tag_r;
    if ((i_frame_end_valid && (i_frame_end_stat.tag == acq_tag_r)) ||
        (i_overflow_valid && (i_overflow_tag == acq_tag_r))) begin
      acq_valid_nxt = 1'b0;
    end
    if (i_frame_start) begin
      acq_valid_nxt = dec_ok_r;
      acq_tag_nxt   = dec_tag_r;
    end
    if (i_soft_active) acq_valid_nxt = 1'b0;

    // Only the frame that is still acquiring may be dropped by ingest
    acq_drop_nxt = i_claim_done_valid && (i_claim_status != CLAIM_OK) && acq_valid_r &&
        (i_claim_done_tag == acq_tag_r) && acq_valid_nxt && !i_frame_start;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_CTX; i++) ctx_r[i].valid <= 1'b0;
      acq_open_r    <= '0;
      acq_wd_on_r   <= '0;
      cube_done_r   <= '0;
      claim_done_r  <= '0;
      buf_held_r    <= '0;
      p1_started_r  <= '0;
      proc_done_r   <= '0;
      cur_ok_r      <= 1'b1;
      frame_count_r <= '0;
      drop_count_r  <= '0;
      drop_pend_r   <= '0;
      dec_cfg_ok_r  <= 1'b0;
      dec_commit_r  <= 1'b0;
      dec_ok_r      <= 1'b0;
      dec_tag_r     <= '0;
      dec_buf_r     <= 1'b0;
      dec_reason_r  <= DROP_NONE;
      dec_take_r    <= 1'b0;
      dec_run_r     <= 1'b0;
      acq_valid_r   <= 1'b0;
      acq_tag_r     <= '0;
      acq_drop_r    <= 1'b0;
      claim_valid_r <= 1'b0;
    end else begin
      ctx_r         <= ctx_nxt;
      acq_open_r    <= acq_open_nxt;
      acq_wd_on_r   <= acq_wd_on_nxt;
      cube_done_r   <= cube_done_nxt;
      claim_done_r  <= claim_done_nxt;
      buf_held_r    <= buf_held_nxt;
      p1_started_r  <= p1_started_nxt;
      proc_done_r   <= proc_done_nxt;
      cur_ok_r      <= cur_ok_nxt;
      frame_count_r <= frame_count_nxt;
      drop_count_r  <= drop_count_nxt;
      drop_pend_r   <= drop_pend_nxt;
      dec_cfg_ok_r  <= dec_cfg_ok_nxt;
      dec_commit_r  <= dec_commit_nxt;
      dec_ok_r      <= dec_ok_nxt;
      dec_tag_r     <= dec_tag_nxt;
      dec_buf_r     <= dec_buf_nxt;
      dec_reason_r  <= dec_reason_nxt;
      dec_take_r    <= dec_take_nxt;
      dec_run_r     <= dec_run_nxt;
      acq_valid_r   <= acq_valid_nxt;
      acq_tag_r     <= acq_tag_nxt;
      acq_drop_r    <= acq_drop_nxt;
      claim_valid_r <= i_frame_start && dec_ok_r;
    end
  end

  // Context payloads need no reset: nothing reads them before their valid bit
  // or start pulse
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < NUM_CTX; i++) begin
      desc_index_r[i] <= desc_index_nxt[i];
      acq_wd_r[i]     <= acq_wd_nxt[i];
    end
    rec_r <= rec_nxt;
    if (i_frame_start && dec_ok_r) begin
      claim_tag_r   <= dec_tag_r;
      claim_index_r <= i_ring_head;
    end
  end

  // The committed set starts as the reset value of the staged set
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cur_cfg_r <= i_staged_cfg;
    else cur_cfg_r <= cur_cfg_nxt;
  end

  always_ff @(posedge i_clk) begin
    dec_cfg_r <= dec_cfg_nxt;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  logic [2:0] live_count;

  always_comb begin
    live_count = '0;
    for (int i = 0; i < NUM_CTX; i++) live_count = live_count + 3'(ctx_r[i].valid);
    for (int i = 0; i < NUM_CTX; i++) begin
      o_ctx_ready[i] = ctx_r[i].valid && claim_done_r[i] && cube_done_r[i] && !buf_held_r[i] &&
          (p1_started_r[i] ? proc_done_r[i] : rec_r[i].dropped);
    end
  end

  assign o_commit_apply = i_frame_start && dec_commit_r;
  assign o_tbl_swap     = i_frame_start && dec_commit_r;
  assign o_next_cfg     = dec_cfg_r;
  assign o_start_ok     = dec_ok_r;
  assign o_start_tag    = dec_tag_r;
  assign o_start_valid  = i_frame_start;
  assign o_start_take   = i_frame_start && dec_take_r;
  assign o_start_queue  = start_drop && !dec_run_r;
  assign o_start_run    = start_drop && dec_run_r;
  assign o_plan_take    = dec_take_r;
  assign o_plan_queue   = !dec_ok_r && !dec_run_r;
  assign o_plan_run     = !dec_ok_r && dec_run_r;
  assign o_start_seq    = frame_count_r;
  assign o_start_reason = dec_reason_r;
  assign o_start_time   = time_prev_r;

  always_ff @(posedge i_clk) begin
    time_prev_r <= i_time_ns;
  end
  assign o_ctx            = ctx_r;
  assign o_ctx_rec        = rec_r;
  assign o_acq_drop       = acq_drop_r;
  assign o_claim_valid    = claim_valid_r;
  assign o_claim_tag      = claim_tag_r;
  assign o_claim_index    = claim_index_r;
  assign o_p1_start_tag   = proc_tag;
  assign o_ego_start_tag  = proc_tag;
  assign o_ego_time       = ego_time;
  assign o_p2_start_tag   = proc_tag;
  assign o_out_flush      = o_p2_flush;
  assign o_grid_restart   = grid_restart || pose_restart_r;
  assign o_frame_time     = ego_time;
  assign o_frame_count    = frame_count_r;
  assign o_drop_count     = drop_count_r + 32'(drop_pend_r);
  assign o_processing     = proc_busy;
  assign o_live_count     = live_count;
  assign o_desc_error     = desc_error;
  assign o_ring_err_valid = ring_err;
  assign o_ring_err_info  = ring_err_info;

  logic unused_seq;
  assign unused_seq = ^{i_p2_stat.tag, i_ego.vx, i_ego.vy, i_ego.yaw, i_ego.pose_speed,
                        i_ego.pose_heading, i_ego.pose_yaw, i_p2_stat.list_count,
                        i_p2_stat.dbs_cells, alloc_now, free_now, release_now};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_start_allocates_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_frame_start && dec_ok_r |-> !ctx_r[dec_tag_r].valid);
  a_free_only_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_ctx_free_valid |-> ctx_r[i_ctx_free_tag].valid && o_ctx_ready[i_ctx_free_tag]);
  logic [NUM_CTX-1:0] holds_buf0;
  logic [NUM_CTX-1:0] holds_buf1;
  always_comb begin
    for (int i = 0; i < NUM_CTX; i++) begin
      holds_buf0[i] = ctx_r[i].valid && buf_held_r[i] && !ctx_r[i].cube_buf;
      holds_buf1[i] = ctx_r[i].valid && buf_held_r[i] && ctx_r[i].cube_buf;
    end
  end
  a_buffer_owner0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(holds_buf0));
  a_buffer_owner1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(holds_buf1));
  a_pose_restart_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pose_restart_r |-> o_p2_start_valid);
  // The record of a pass that starts the grid names no pose source
  a_pose_bits_grid_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_p2_start_valid && (grid_first_r || o_grid_restart) |->
                   !rec_r[proc_tag].quality[Q_POSE_CAN] && !rec_r[proc_tag].quality[Q_POSE_KEPT]);
  a_pose_bits_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_p2_start_valid && !grid_first_r && !o_grid_restart |->
                   rec_r[proc_tag].quality[Q_POSE_CAN] == (i_ego.pose_src == POSE_CAN) &&
                   rec_r[proc_tag].quality[Q_POSE_KEPT] == (i_ego.pose_src == POSE_KEPT));
  a_stage_drop_reason :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fsm_drop |-> fsm_reason != DROP_NONE);
  a_start_enabled_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_start_ok |-> dec_reason_r == DROP_NONE && !dec_run_r);
`endif

endmodule
