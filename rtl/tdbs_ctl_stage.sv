// =============================================================================
// tdbs_ctl_stage.sv : processing order and stage machine
// =============================================================================

module tdbs_ctl_stage
  import tdbs_pkg::*;
#(
    parameter int WD_W = 24
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Context file
    input  logic                       i_push,
    input  logic         [  TAG_W-1:0] i_push_tag,
    input  ctx_t         [NUM_CTX-1:0] i_ctx,
    input  record_t      [NUM_CTX-1:0] i_rec,
    input  logic         [NUM_CTX-1:0] i_cube_done,
    input  logic         [NUM_CTX-1:0] i_claim_done,
    // Pass 1
    input  logic                       i_rd_done_valid,
    input  logic         [  TAG_W-1:0] i_rd_done_tag,
    input  logic                       i_rd_done_err,
    input  logic                       i_p1_done_valid,
    input  logic         [  TAG_W-1:0] i_p1_done_tag,
    input  logic                       i_p1_done_err,
    input  logic                       i_p1_idle,
    // Ego
    input  logic                       i_ego_valid,
    input  logic         [  TAG_W-1:0] i_ego_tag,
    input  logic                       i_ego_idle,
    // Pass 2 and output
    input  logic                       i_p2_done_valid,
    input  logic         [  TAG_W-1:0] i_p2_done_tag,
    input  logic                       i_p2_done_err,
    input  logic                       i_grid_done_valid,
    input  logic         [  TAG_W-1:0] i_grid_done_tag,
    input  logic                       i_out_done_valid,
    input  logic         [  TAG_W-1:0] i_out_done_tag,
    input  logic                       i_out_done_err,
    input  logic                       i_p2_idle,
    input  logic                       i_dma_idle,
    // Soft reset
    input  logic                       i_soft_active,
    input  logic                       i_soft_clear,
    // Stage events
    output logic         [  TAG_W-1:0] o_head_tag,
    output logic         [  TAG_W-1:0] o_proc_tag,
    output logic                       o_busy,
    output logic                       o_drop,
    output drop_reason_e               o_reason,
    output logic         [        1:0] o_stage,
    output logic                       o_finish,
    output logic                       o_release,
    output logic                       o_p1_start,
    output logic                       o_ego_take,
    output logic                       o_out_hit,
    output logic                       o_grid_restart,
    // Stage starts
    output logic                       o_p1_start_valid,
    output logic                       o_p1_flush,
    output logic                       o_ego_start_valid,
    output logic         [ TIME_W-1:0] o_ego_time,
    output logic                       o_p2_start_valid,
    output logic                       o_p2_flush
);

  // A flush is held at least this long before the idle flags are trusted
  localparam logic [1:0] FLUSH_MIN = 2'd2;

  typedef enum logic [2:0] {
    PROC_IDLE,
    PROC_P1,
    PROC_EGO,
    PROC_P2,
    PROC_FLUSH1,
    PROC_FLUSH2
  } proc_state_e;

  // ===========================================================================
  // State
  // ===========================================================================
  logic         [ TAG_W-1:0] order_r          [NUM_CTX];
  logic         [ TAG_W-1:0] order_rd_r;
  logic         [ TAG_W-1:0] order_wr_r;
  logic         [   TAG_W:0] order_count_r;
  logic                      order_push;
  logic                      order_pop;
  logic         [ TAG_W-1:0] head_tag;

  proc_state_e               proc_state_r;
  proc_state_e               proc_state_nxt;
  logic         [ TAG_W-1:0] proc_tag_r;
  logic         [ TAG_W-1:0] proc_tag_nxt;
  logic         [  WD_W-1:0] watchdog_r;
  logic         [  WD_W-1:0] watchdog_nxt;
  logic         [       1:0] flush_count_r;
  logic         [       1:0] flush_count_nxt;
  logic                      p2_seen_r;
  logic                      p2_seen_nxt;
  logic                      grid_seen_r;
  logic                      grid_seen_nxt;
  logic                      out_seen_r;
  logic                      out_seen_nxt;
  logic                      grid_restart_r;
  logic                      grid_restart_nxt;
  logic                      p1_start_r;
  logic                      ego_start_r;
  logic                      p2_start_r;
  logic         [TIME_W-1:0] ego_time_r;
  logic         [TIME_W-1:0] ego_time_nxt;

  // ===========================================================================
  // Stage machine
  // ===========================================================================
  logic                      fsm_drop;
  drop_reason_e              fsm_reason;
  logic         [       1:0] fsm_stage;
  logic                      fsm_finish;
  logic                      fsm_release;
  logic                      fsm_p1_start;
  logic                      fsm_ego_start;
  logic                      fsm_p2_start;
  logic                      fsm_ego_take;
  logic                      wd_expired;
  logic                      p2_hit;
  logic                      grid_hit;
  logic                      out_hit;

  assign head_tag = order_r[order_rd_r];

  always_comb begin
    proc_state_nxt  = proc_state_r;
    proc_tag_nxt    = proc_tag_r;
    watchdog_nxt    = (watchdog_r != '0) ? watchdog_r - 1'b1 : '0;
    flush_count_nxt = '0;
    p2_seen_nxt     = p2_seen_r;
    grid_seen_nxt   = grid_seen_r;
    out_seen_nxt    = out_seen_r;
    ego_time_nxt    = ego_time_r;
    fsm_drop        = 1'b0;
    fsm_reason      = DROP_NONE;
    fsm_stage       = STAGE_ACQ;
    fsm_finish      = 1'b0;
    fsm_release     = 1'b0;
    fsm_p1_start    = 1'b0;
    fsm_ego_start   = 1'b0;
    fsm_p2_start    = 1'b0;
    fsm_ego_take    = 1'b0;
    wd_expired      = watchdog_r == '0;
    p2_hit          = i_p2_done_valid && (i_p2_done_tag == proc_tag_r);
    grid_hit        = i_grid_done_valid && (i_grid_done_tag == proc_tag_r);
    out_hit         = i_out_done_valid && (i_out_done_tag == proc_tag_r);

    unique case (proc_state_r)
      PROC_IDLE: begin
        if ((order_count_r != '0) && !i_soft_active && !i_rec[head_tag].dropped &&
            i_cube_done[head_tag] && i_claim_done[head_tag]) begin
          fsm_p1_start   = 1'b1;
          proc_tag_nxt   = head_tag;
          proc_state_nxt = PROC_P1;
          watchdog_nxt   = i_ctx[head_tag].cfg.wdog_pass1;
        end
      end

      PROC_P1: begin
        if ((i_rd_done_valid && (i_rd_done_tag == proc_tag_r) && i_rd_done_err) ||
            (i_p1_done_valid && (i_p1_done_tag == proc_tag_r) && i_p1_done_err)) begin
          fsm_drop       = 1'b1;
          fsm_reason     = DROP_AXI_ERROR;
          proc_state_nxt = PROC_FLUSH1;
        end else if (i_p1_done_valid && (i_p1_done_tag == proc_tag_r)) begin
          fsm_ego_start  = 1'b1;
          ego_time_nxt   = i_rec[proc_tag_r].t_last;
          proc_state_nxt = PROC_EGO;
          watchdog_nxt   = i_ctx[proc_tag_r].cfg.wdog_ego;
        end else if (wd_expired) begin
          fsm_drop       = 1'b1;
          fsm_reason     = DROP_WATCHDOG;
          fsm_stage      = STAGE_PASS1;
          proc_state_nxt = PROC_FLUSH1;
        end
      end

      PROC_EGO: begin
        if (i_ego_valid && (i_ego_tag == proc_tag_r)) begin
          fsm_ego_take   = 1'b1;
          fsm_p2_start   = 1'b1;
          p2_seen_nxt    = 1'b0;
          grid_seen_nxt  = 1'b0;
          out_seen_nxt   = 1'b0;
          proc_state_nxt = PROC_P2;
          watchdog_nxt   = i_ctx[proc_tag_r].cfg.wdog_pass2;
        end else if (wd_expired) begin
          fsm_drop       = 1'b1;
          fsm_reason     = DROP_WATCHDOG;
          fsm_stage      = STAGE_EGO;
          proc_state_nxt = PROC_FLUSH1;
        end
      end

      PROC_P2: begin
        if (p2_hit) p2_seen_nxt = 1'b1;
        if (grid_hit) grid_seen_nxt = 1'b1;
        if (out_hit) out_seen_nxt = 1'b1;
        if ((p2_hit && i_p2_done_err) || (out_hit && i_out_done_err)) begin
          fsm_drop       = 1'b1;
          fsm_reason     = DROP_AXI_ERROR;
          proc_state_nxt = PROC_FLUSH2;
        end else if (p2_seen_nxt && grid_seen_nxt && out_seen_nxt) begin
          fsm_finish     = 1'b1;
          proc_state_nxt = PROC_IDLE;
        end else if (wd_expired) begin
          fsm_drop       = 1'b1;
          fsm_reason     = DROP_WATCHDOG;
          fsm_stage      = STAGE_PASS2;
          proc_state_nxt = PROC_FLUSH2;
        end
      end

      PROC_FLUSH1: begin
        flush_count_nxt = (flush_count_r == FLUSH_MIN) ? flush_count_r : flush_count_r + 1'b1;
        if ((flush_count_r == FLUSH_MIN) && i_p1_idle && i_ego_idle) begin
          fsm_finish     = 1'b1;
          fsm_release    = 1'b1;
          proc_state_nxt = PROC_IDLE;
        end
      end

      PROC_FLUSH2: begin
        flush_count_nxt = (flush_count_r == FLUSH_MIN) ? flush_count_r : flush_count_r + 1'b1;
        if ((flush_count_r == FLUSH_MIN) && i_p2_idle && i_dma_idle) begin
          fsm_finish     = 1'b1;
          fsm_release    = 1'b1;
          proc_state_nxt = PROC_IDLE;
        end
      end

      default: proc_state_nxt = PROC_IDLE;
    endcase

    // A drop once pass 2 has begun leaves the grid half updated. A soft reset
    // starts the grid anyway, so it cancels a pending restart.
    grid_restart_nxt = (grid_restart_r && !p2_start_r) || (fsm_drop && (proc_state_r == PROC_P2));

    if (i_soft_active) begin
      proc_state_nxt   = PROC_IDLE;
      grid_restart_nxt = 1'b0;
    end
  end

  // ===========================================================================
  // Processing order
  // ===========================================================================
  assign order_push = i_push;
  assign order_pop  = (order_count_r != '0) && (fsm_p1_start || i_rec[head_tag].dropped);

  always_ff @(posedge i_clk) begin
    if (order_push) order_r[order_wr_r] <= i_push_tag;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_rd_r     <= '0;
      order_wr_r     <= '0;
      order_count_r  <= '0;
      proc_state_r   <= PROC_IDLE;
      proc_tag_r     <= '0;
      watchdog_r     <= '0;
      flush_count_r  <= '0;
      p2_seen_r      <= 1'b0;
      grid_seen_r    <= 1'b0;
      out_seen_r     <= 1'b0;
      grid_restart_r <= 1'b0;
      p1_start_r     <= 1'b0;
      ego_start_r    <= 1'b0;
      p2_start_r     <= 1'b0;
    end else begin
      proc_state_r   <= proc_state_nxt;
      proc_tag_r     <= proc_tag_nxt;
      watchdog_r     <= watchdog_nxt;
      flush_count_r  <= flush_count_nxt;
      p2_seen_r      <= p2_seen_nxt;
      grid_seen_r    <= grid_seen_nxt;
      out_seen_r     <= out_seen_nxt;
      grid_restart_r <= grid_restart_nxt;
      p1_start_r     <= fsm_p1_start;
      ego_start_r    <= fsm_ego_start;
      p2_start_r     <= fsm_p2_start;

      if (i_soft_clear) begin
        order_rd_r    <= '0;
        order_wr_r    <= '0;
        order_count_r <= '0;
      end else begin
        if (order_push) order_wr_r <= order_wr_r + 1'b1;
        if (order_pop) order_rd_r <= order_rd_r + 1'b1;
        order_count_r <= order_count_r + (TAG_W + 1)'(order_push) - (TAG_W + 1)'(order_pop);
      end
    end
  end

  // The frame time needs no reset: nothing reads it before its start pulse
  always_ff @(posedge i_clk) begin
    ego_time_r <= ego_time_nxt;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_head_tag        = head_tag;
  assign o_proc_tag        = proc_tag_r;
  assign o_busy            = proc_state_r != PROC_IDLE;
  assign o_drop            = fsm_drop;
  assign o_reason          = fsm_reason;
  assign o_stage           = fsm_stage;
  assign o_finish          = fsm_finish;
  assign o_release         = fsm_release;
  assign o_p1_start        = fsm_p1_start;
  assign o_ego_take        = fsm_ego_take;
  assign o_out_hit         = out_hit;
  assign o_grid_restart    = grid_restart_r;
  assign o_p1_start_valid  = p1_start_r;
  assign o_p1_flush        = proc_state_r == PROC_FLUSH1;
  assign o_ego_start_valid = ego_start_r;
  assign o_ego_time        = ego_time_r;
  assign o_p2_start_valid  = p2_start_r;
  assign o_p2_flush        = proc_state_r == PROC_FLUSH2;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_order_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) order_count_r <= (TAG_W + 1)'(NUM_CTX));
  a_proc_tag_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   proc_state_r != PROC_IDLE |-> i_ctx[proc_tag_r].valid || i_soft_active);
  a_flush_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_p1_flush && o_p2_flush));
`endif

endmodule
