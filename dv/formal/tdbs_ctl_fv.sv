// =============================================================================
// tdbs_ctl_fv.sv : ctl formal harness with unit and host models
// =============================================================================

// Every model reacts to choice inputs, so any input sequence is legal stimulus.
// With BOUNDED set, each model answers within WAIT cycles and the host sets up
// a ring of LIVE_RING descriptors and keeps it supplied, which the
// bounded-liveness proof needs.
module tdbs_ctl_fv
  import tdbs_pkg::*;
#(
    parameter int RING_MAX   = 4,
    parameter int WAIT       = 2,
    parameter bit BOUNDED    = 1'b0,
    parameter bit DATA_ERR   = 1'b1,
    parameter bit RING_ERR   = 1'b1,
    parameter bit SOFT       = 1'b1,
    parameter int START_GAP  = 0,
    parameter int LIVE_BOUND = 64,
    parameter bit HOST_SMALL = 1'b0,
    parameter int LIVE_RING  = RING_MAX,
    parameter int WATCH_FROM = 0
) (
    input logic              i_clk,
    input logic              i_rst_n,
    // Host choices
    input logic              i_host_go,
    input logic [       3:0] i_host_sel,
    input logic [      31:0] i_host_data,
    // Ingest choices
    input logic              i_start_req,
    input logic              i_end_req,
    input logic              i_overflow_req,
    input logic              i_missing_req,
    // Unit choices
    input logic              i_cube_req,
    input logic [ TAG_W-1:0] i_cube_tag,
    input logic              i_claim_req,
    input logic [ TAG_W-1:0] i_claim_tag,
    input logic [       1:0] i_claim_code,
    input logic              i_rd_req,
    input logic              i_p1_req,
    input logic              i_ego_req,
    input logic              i_p2_req,
    input logic              i_grid_req,
    input logic              i_out_req,
    input logic              i_idle_req,
    input logic [       4:0] i_err_req,
    input logic              i_rec_ready_req,
    input logic              i_rec_done_req,
    input logic [       2:0] i_refresh_req,
    input logic              i_watch_req,
    input logic [TIME_W-1:0] i_time_ns
);

  localparam int RING_CNT_W = RING_IDX_W + 1;
  localparam int SLOT_W = $clog2(RING_MAX);
  localparam int WAIT_W = $clog2(WAIT + 1);
  localparam int GAP_W = $clog2(START_GAP + 2);
  localparam int LIVE_W = $clog2(LIVE_BOUND + 2);

  // Host write selections
  localparam logic [3:0] H_CTRL = 4'd0;
  localparam logic [3:0] H_DOORBELL = 4'd1;
  localparam logic [3:0] H_RING_SIZE = 4'd2;
  localparam logic [3:0] H_FRAME_SIZE = 4'd3;
  localparam logic [3:0] H_WATCHDOG = 4'd4;
  localparam logic [3:0] H_CUBE_BASE0 = 4'd5;
  localparam logic [3:0] H_CHIRP_GAP = 4'd6;
  localparam logic [3:0] H_CFAR_CTRL = 4'd7;
  localparam logic [3:0] H_RWIN = 4'd8;
  localparam logic [3:0] H_DWIN = 4'd9;
  localparam logic [3:0] H_CAL = 4'd10;
  localparam logic [3:0] H_RING_BASE = 4'd11;
  localparam logic [3:0] H_SAT_CTRL = 4'd12;
  localparam logic [3:0] H_MOUNT_POS = 4'd13;
  localparam logic [3:0] H_DBS_TOL = 4'd14;
  localparam logic [3:0] H_COMMIT = 4'd15;

  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_COMMIT = 32'h2;
  localparam logic [31:0] CTRL_SOFT = 32'h4;
  localparam logic [31:0] CTRL_SETUP = 32'h8;

  // ===========================================================================
  // Reset bookkeeping
  // ===========================================================================
  logic rst_seen_r = 1'b0;
  logic checking;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) rst_seen_r <= 1'b1;
  end

  assign checking = i_rst_n && rst_seen_r;

`ifdef FORMAL
  // Reset is held for the first two cycles, as the specification requires
  logic [1:0] init_count_r = 2'd0;
  always_ff @(posedge i_clk) begin
    if (init_count_r != 2'd2) init_count_r <= init_count_r + 2'd1;
  end
  always_comb assume (i_rst_n == (init_count_r == 2'd2));
`endif

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic                            awvalid;
  logic                            awready;
  logic          [AXIL_ADDR_W-1:0] awaddr;
  logic                            wvalid;
  logic                            wready;
  logic          [AXIL_DATA_W-1:0] wdata;
  logic                            bvalid;
  logic          [            1:0] bresp;
  logic                            arready;
  logic                            rvalid;
  logic          [AXIL_DATA_W-1:0] rdata;
  logic          [            1:0] rresp;
  logic                            irq;
  ctx_t          [    NUM_CTX-1:0] ctx;
  logic                            tbl_wr_valid;
  tbl_wr_t                         tbl_wr;
  logic          [            2:0] refresh_valid;
  logic          [            2:0] refresh_bank;
  logic          [            2:0] refresh_busy;
  logic          [           31:0] can_speed;
  logic          [     TIME_W-1:0] can_speed_ts;
  logic          [           31:0] can_yaw;
  logic          [     TIME_W-1:0] can_yaw_ts;
  logic                            soft_reset;
  logic                            discard_all;
  logic          [           23:0] fatal_timeout;
  logic                            acq_enable;
  cfg_t                            next_cfg;
  logic                            start_ok;
  logic          [      TAG_W-1:0] start_tag;
  logic                            frame_start;
  logic                            acq_drop;
  logic                            overflow_valid;
  logic          [      TAG_W-1:0] overflow_tag;
  logic                            frame_end_valid;
  acq_stat_t                       frame_end_stat;
  logic                            acquiring;
  logic                            cube_done_valid;
  logic          [      TAG_W-1:0] cube_done_tag;
  logic                            cube_done_err;
  logic                            p1_start_valid;
  logic          [      TAG_W-1:0] p1_start_tag;
  logic                            p1_flush;
  logic                            rd_done_valid;
  logic                            rd_done_err;
  logic                            p1_done_valid;
  logic                            p1_done_err;
  logic                            p1_idle;
  logic                            ego_start_valid;
  logic          [      TAG_W-1:0] ego_start_tag;
  logic          [     TIME_W-1:0] ego_time;
  logic                            ego_valid;
  ego_t                            ego;
  logic                            ego_idle;
  logic                            p2_start_valid;
  logic          [      TAG_W-1:0] p2_start_tag;
  logic                            p2_flush;
  logic                            grid_restart;
  logic          [     TIME_W-1:0] frame_time;
  logic                            p2_done_valid;
  logic                            p2_done_err;
  p2_stat_t                        p2_stat;
  logic                            grid_done_valid;
  logic                            out_done_valid;
  logic                            out_done_err;
  logic                            p2_idle;
  logic                            out_flush;
  logic          [ AXI_ADDR_W-1:0] ring_base;
  logic                            claim_valid;
  logic          [      TAG_W-1:0] claim_tag;
  logic          [ RING_IDX_W-1:0] claim_index;
  logic                            claim_done_valid;
  logic          [      TAG_W-1:0] claim_done_tag;
  claim_status_e                   claim_status;
  logic                            rec_valid;
  logic                            rec_ready;
  logic          [ RING_IDX_W-1:0] rec_index;
  record_t                         rec;
  logic                            rec_done_valid;
  logic                            rec_done_err;
  logic                            dma_idle;

  logic          [      TAG_W-1:0] p1_tag_r;
  logic          [      TAG_W-1:0] ego_tag_r;
  logic          [      TAG_W-1:0] p2_tag_r;

  tdbs_ctl u_ctl (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_time_ns          (i_time_ns),
      .i_s_axil_awvalid   (awvalid),
      .o_s_axil_awready   (awready),
      .i_s_axil_awaddr    (awaddr),
      .i_s_axil_awprot    (3'd0),
      .i_s_axil_wvalid    (wvalid),
      .o_s_axil_wready    (wready),
      .i_s_axil_wdata     (wdata),
      .i_s_axil_wstrb     (4'hF),
      .o_s_axil_bvalid    (bvalid),
      .i_s_axil_bready    (1'b1),
      .o_s_axil_bresp     (bresp),
      .i_s_axil_arvalid   (1'b0),
      .o_s_axil_arready   (arready),
      .i_s_axil_araddr    ('0),
      .i_s_axil_arprot    (3'd0),
      .o_s_axil_rvalid    (rvalid),
      .i_s_axil_rready    (1'b1),
      .o_s_axil_rdata     (rdata),
      .o_s_axil_rresp     (rresp),
      .o_irq              (irq),
      .o_ctx              (ctx),
      .o_tbl_wr_valid     (tbl_wr_valid),
      .o_tbl_wr           (tbl_wr),
      .o_tbl_refresh_valid(refresh_valid),
      .o_tbl_refresh_bank (refresh_bank),
      .i_tbl_refresh_busy (refresh_busy),
      .o_can_speed        (can_speed),
      .o_can_speed_ts     (can_speed_ts),
      .o_can_yaw          (can_yaw),
      .o_can_yaw_ts       (can_yaw_ts),
      .o_soft_reset       (soft_reset),
      .o_discard_all      (discard_all),
      .o_fatal_timeout    (fatal_timeout),
      .o_acq_enable       (acq_enable),
      .i_chirp_start      (i_start_req),
      .o_next_cfg         (next_cfg),
      .o_start_ok         (start_ok),
      .o_start_tag        (start_tag),
      .i_frame_start      (frame_start),
      .o_acq_drop         (acq_drop),
      .i_overflow_valid   (overflow_valid),
      .i_overflow_tag     (overflow_tag),
      .i_frame_end_valid  (frame_end_valid),
      .i_frame_end_stat   (frame_end_stat),
      .i_acquiring        (acquiring),
      .i_itfm_valid       (1'b0),
      .i_itfm_tag         ('0),
      .i_itfm_count       ('0),
      .i_rfft_sat_valid   (1'b0),
      .i_rfft_sat_tag     ('0),
      .i_rfft_sat_count   ('0),
      .i_cube_done_valid  (cube_done_valid),
      .i_cube_done_tag    (cube_done_tag),
      .i_cube_done_err    (cube_done_err),
      .o_p1_start_valid   (p1_start_valid),
      .o_p1_start_tag     (p1_start_tag),
      .o_p1_flush         (p1_flush),
      .i_rd_done_valid    (rd_done_valid),
      .i_rd_done_tag      (p1_tag_r),
      .i_rd_done_err      (rd_done_err),
      .i_dfft_sat_valid   (1'b0),
      .i_dfft_sat_tag     ('0),
      .i_dfft_sat_count   ('0),
      .i_cfar_stat_valid  (1'b0),
      .i_cfar_stat        ('0),
      .i_p1_done_valid    (p1_done_valid),
      .i_p1_done_tag      (p1_tag_r),
      .i_p1_done_err      (p1_done_err),
      .i_p1_idle          (p1_idle),
      .o_ego_start_valid  (ego_start_valid),
      .o_ego_start_tag    (ego_start_tag),
      .o_ego_time         (ego_time),
      .i_ego_valid        (ego_valid),
      .i_ego              (ego),
      .i_ego_idle         (ego_idle),
      .o_p2_start_valid   (p2_start_valid),
      .o_p2_start_tag     (p2_start_tag),
      .o_p2_flush         (p2_flush),
      .o_grid_restart     (grid_restart),
      .o_frame_time       (frame_time),
      .i_p2_done_valid    (p2_done_valid),
      .i_p2_done_tag      (p2_tag_r),
      .i_p2_stat          (p2_stat),
      .i_p2_done_err      (p2_done_err),
      .i_grid_done_valid  (grid_done_valid),
      .i_grid_done_tag    (p2_tag_r),
      .i_out_done_valid   (out_done_valid),
      .i_out_done_tag     (p2_tag_r),
      .i_out_done_err     (out_done_err),
      .i_list_count       ('0),
      .i_list_over        ('0),
      .i_p2_idle          (p2_idle),
      .o_out_flush        (out_flush),
      .o_ring_base        (ring_base),
      .o_claim_valid      (claim_valid),
      .o_claim_tag        (claim_tag),
      .o_claim_index      (claim_index),
      .i_claim_done_valid (claim_done_valid),
      .i_claim_done_tag   (claim_done_tag),
      .i_claim_status     (claim_status),
      .o_rec_valid        (rec_valid),
      .i_rec_ready        (rec_ready),
      .o_rec_index        (rec_index),
      .o_rec              (rec),
      .i_rec_done_valid   (rec_done_valid),
      .i_rec_done_err     (rec_done_err),
      .i_fatal            (1'b0),
      .i_dma_idle         (dma_idle)
  );

  // Internal events the models and shadows observe
  logic                  soft_active;
  logic                  soft_clear;
  logic                  claim_now;
  logic [RING_IDX_W-1:0] ring_head;
  logic [RING_IDX_W-1:0] ring_tail;
  logic [RING_CNT_W-1:0] ring_count;
  logic [RING_CNT_W-1:0] ring_room;
  logic                  commit_pend;
  cfg_t                  staged_cfg;
  logic                  wr_fire;
  logic [          31:0] frame_count;

  assign soft_active = u_ctl.soft_active;
  assign soft_clear  = u_ctl.soft_clear;
  assign claim_now   = u_ctl.start_take || u_ctl.u_recq.assign_now;
  assign ring_head   = u_ctl.ring_head;
  assign ring_tail   = u_ctl.ring_tail;
  assign ring_count  = u_ctl.ring_count;
  assign ring_room   = u_ctl.ring_room;
  assign commit_pend = u_ctl.commit_pend;
  assign staged_cfg  = u_ctl.staged_cfg;
  assign wr_fire     = u_ctl.u_regs.wr_fire;
  assign frame_count = u_ctl.frame_count;

  // ===========================================================================
  // Descriptor shadow: host-owned, given to hardware, claimed by hardware
  // ===========================================================================
  function automatic logic [RING_IDX_W-1:0] ring_wrap(input logic [RING_IDX_W+1:0] value,
                                                      input logic [RING_CNT_W-1:0] size);
    logic [RING_IDX_W+1:0] wrapped;
    wrapped = value;
    for (int k = 0; k < RING_MAX; k++) begin
      if ((size != '0) && (wrapped >= (RING_IDX_W + 2)'(size))) wrapped = wrapped - size;
    end
    return wrapped[RING_IDX_W-1:0];
  endfunction

  logic [   RING_MAX-1:0] given_r;
  logic [   RING_MAX-1:0] claimed_r;
  logic [ RING_CNT_W-1:0] size_r;
  logic [ RING_CNT_W-1:0] host_size_r;
  logic [ RING_IDX_W-1:0] host_ptr_r;
  logic [ RING_IDX_W-1:0] exp_tail_r;
  logic [      SEQ_W-1:0] exp_seq_r;
  logic [ RING_CNT_W-1:0] claimed_count;
  logic [ RING_CNT_W-1:0] given_count;
  logic [ RING_CNT_W-1:0] host_owned;

  // Host write in flight
  logic                   wr_busy_r;
  logic                   aw_pend_r;
  logic                   w_pend_r;
  logic [            3:0] wr_sel_r;
  logic [           31:0] wr_data_r;
  logic [AXIL_ADDR_W-1:0] wr_addr_r;
  logic                   b_ok;
  logic                   bell_ok;
  logic                   setup_ok;
  logic [ RING_CNT_W-1:0] bell_count;
  logic                   bell_over;

  // Record hand-over and return
  logic                   rec_take;
  logic                   rec_pend_r;
  logic [ RING_IDX_W-1:0] rec_idx_r;
  logic                   ret_ok;

  assign b_ok       = bvalid && (bresp == RESP_OKAY);
  assign bell_count = wr_data_r[RING_CNT_W-1:0];
  assign bell_ok    = b_ok && (wr_sel_r == H_DOORBELL) && (bell_count != '0);
  assign setup_ok   = b_ok && (wr_sel_r == H_CTRL) && wr_data_r[3];
  assign rec_take   = rec_valid && rec_ready;
  assign ret_ok     = rec_done_valid && !rec_done_err;

  // Descriptors from a start index on, in ring order
  function automatic logic [RING_MAX-1:0] ring_arc(input logic [RING_IDX_W-1:0] first,
                                                   input logic [RING_CNT_W-1:0] count,
                                                   input logic [RING_CNT_W-1:0] size);
    logic [  RING_MAX-1:0] arc;
    logic [RING_IDX_W-1:0] index;
    arc = '0;
    for (int k = 0; k < RING_MAX; k++) begin
      index = ring_wrap((RING_IDX_W + 2)'(first) + (RING_IDX_W + 2)'(k), size);
      if ((RING_CNT_W'(k) < count) && (index < RING_IDX_W'(RING_MAX)))
        arc[index[SLOT_W-1:0]] = 1'b1;
    end
    return arc;
  endfunction

  logic [RING_MAX-1:0] given_arc;
  logic [RING_MAX-1:0] claimed_arc;

  assign given_arc   = ring_arc(ring_head, ring_count, size_r);
  assign claimed_arc = ring_arc(ring_tail, claimed_count, size_r);

  always_comb begin
    claimed_count = '0;
    given_count   = '0;
    for (int i = 0; i < RING_MAX; i++) begin
      claimed_count = claimed_count + RING_CNT_W'(claimed_r[i]);
      given_count   = given_count + RING_CNT_W'(given_r[i]);
    end
    host_owned = (size_r > claimed_count + given_count) ? size_r - claimed_count - given_count : '0;
    bell_over = bell_ok && (bell_count > host_owned);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      given_r     <= '0;
      claimed_r   <= '0;
      size_r      <= '0;
      host_size_r <= '0;
      host_ptr_r  <= '0;
      exp_tail_r  <= '0;
      exp_seq_r   <= '0;
    end else begin
      // Doorbell gives descriptors from the host pointer on
      if (bell_ok && !bell_over) begin
        for (int k = 0; k < RING_MAX; k++) begin
          if (RING_CNT_W'(k) < bell_count) begin
            given_r[ring_wrap((RING_IDX_W+2)'(host_ptr_r)+(RING_IDX_W+2)'(k), size_r)] <= 1'b1;
          end
        end
        host_ptr_r <= ring_wrap(
            (RING_IDX_W + 2)'(host_ptr_r) + (RING_IDX_W + 2)'(bell_count), size_r
        );
      end
      if (claim_now && (ring_head < RING_IDX_W'(RING_MAX))) begin
        given_r[ring_head[SLOT_W-1:0]]   <= 1'b0;
        claimed_r[ring_head[SLOT_W-1:0]] <= 1'b1;
      end
      if (ret_ok) begin
        if (rec_idx_r < RING_IDX_W'(RING_MAX)) claimed_r[rec_idx_r[SLOT_W-1:0]] <= 1'b0;
        exp_tail_r <= ring_wrap((RING_IDX_W + 2)'(exp_tail_r) + 1'b1, size_r);
        exp_seq_r  <= exp_seq_r + 1'b1;
      end
      if (b_ok && (wr_sel_r == H_RING_SIZE)) host_size_r <= wr_data_r[RING_CNT_W-1:0];
      if (setup_ok) begin
        given_r    <= '0;
        claimed_r  <= '0;
        size_r     <= host_size_r;
        host_ptr_r <= '0;
        exp_tail_r <= '0;
      end
      if (soft_clear) begin
        given_r    <= '0;
        claimed_r  <= '0;
        size_r     <= '0;
        host_ptr_r <= '0;
        exp_tail_r <= '0;
        exp_seq_r  <= '0;
      end
    end
  end

  // ===========================================================================
  // Host: one AXI4-Lite write at a time
  // ===========================================================================
  logic [WAIT_W-1:0] bell_wait_r;
  logic [       1:0] script_r;
  logic              host_start;
  logic [       3:0] host_sel;
  logic [      31:0] host_data;
  logic              bell_force;

  function automatic logic [AXIL_ADDR_W-1:0] host_addr(input logic [3:0] sel);
    logic [AXIL_ADDR_W-1:0] addr;
    unique case (sel)
      H_CTRL, H_COMMIT: addr = 16'h0008;
      H_DOORBELL:       addr = 16'h0018;
      H_RING_SIZE:      addr = 16'h0028;
      H_FRAME_SIZE:     addr = 16'h0040;
      H_WATCHDOG:       addr = 16'h009C;
      H_CUBE_BASE0:     addr = 16'h0048;
      H_CHIRP_GAP:      addr = 16'h0060;
      H_CFAR_CTRL:      addr = 16'h0070;
      H_RWIN:           addr = 16'h1000;
      H_DWIN:           addr = 16'h1800;
      H_CAL:            addr = 16'h1C00;
      H_RING_BASE:      addr = 16'h0020;
      H_SAT_CTRL:       addr = 16'h006C;
      H_MOUNT_POS:      addr = 16'h0080;
      default:          addr = 16'h0090;
    endcase
    return addr;
  endfunction

  // Bounded mode sets the ring up once, keeps frames enabled and gives back
  // every descriptor it owns within WAIT cycles
  always_comb begin
    bell_force = BOUNDED && (script_r == 2'd3) && (host_owned != '0) && (bell_wait_r == WAIT_W'(WAIT));
    host_start = !wr_busy_r && (i_host_go || (BOUNDED && (script_r != 2'd3)) || bell_force);
    host_sel = i_host_sel;
    host_data = i_host_data;

    // A small host writes two values per staged register, one of them legal,
    // which keeps deep bounded runs within reach
    if (HOST_SMALL) begin
      unique case (host_sel)
        H_FRAME_SIZE:
        host_data = i_host_data[0] ? (i_host_data[1] ? 32'h1020_0080 : 32'h3100_0200) : 32'h0;
        H_WATCHDOG: host_data = i_host_data[0] ? 32'd3 : 32'h0040_0000;
        H_CUBE_BASE0: host_data = i_host_data[0] ? 32'h0000_0100 : 32'h0000_0001;
        H_CHIRP_GAP: host_data = i_host_data[0] ? 32'h0000_0010 : 32'h0000_0004;
        H_CFAR_CTRL: host_data = i_host_data[0] ? 32'h0000_0112 : 32'h0000_0000;
        H_RWIN, H_DWIN, H_CAL, H_RING_BASE, H_SAT_CTRL, H_MOUNT_POS, H_DBS_TOL:
        host_data = {30'd0, i_host_data[1:0]};
        default: ;
      endcase
    end

    if (host_sel == H_CTRL) begin
      host_data = i_host_data & (CTRL_ENABLE | CTRL_COMMIT | CTRL_SETUP | (SOFT ? CTRL_SOFT : 32'h0));
    end else if (host_sel == H_COMMIT) begin
      host_data = CTRL_ENABLE | CTRL_COMMIT;
    end else if (host_sel == H_RING_SIZE) begin
      host_data = i_host_data[2] ? 32'(RING_MAX) : 32'(i_host_data[1:0]);
    end else if (host_sel == H_DOORBELL) begin
      host_data = {23'd0, i_host_data[8:0]};
    end

    if (BOUNDED) begin
      if (script_r == 2'd0) begin
        host_sel  = H_RING_SIZE;
        host_data = 32'(LIVE_RING);
      end else if (script_r == 2'd1) begin
        host_sel  = H_CTRL;
        host_data = CTRL_SETUP;
      end else if (script_r == 2'd2) begin
        host_sel  = H_CTRL;
        host_data = CTRL_ENABLE;
      end else if (bell_force) begin
        host_sel  = H_DOORBELL;
        host_data = 32'(host_owned);
      end else if ((host_sel == H_CTRL) || (host_sel == H_RING_SIZE) || (host_sel == H_RING_BASE)) begin
        host_sel  = H_COMMIT;
        host_data = CTRL_ENABLE | CTRL_COMMIT;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_busy_r   <= 1'b0;
      aw_pend_r   <= 1'b0;
      w_pend_r    <= 1'b0;
      wr_sel_r    <= '0;
      wr_data_r   <= '0;
      wr_addr_r   <= '0;
      script_r    <= '0;
      bell_wait_r <= '0;
    end else begin
      if (host_start) begin
        wr_busy_r <= 1'b1;
        aw_pend_r <= 1'b1;
        w_pend_r  <= 1'b1;
        wr_sel_r  <= host_sel;
        wr_data_r <= host_data;
        wr_addr_r <= host_addr(host_sel);
      end else begin
        if (awready) aw_pend_r <= 1'b0;
        if (wready) w_pend_r <= 1'b0;
        if (bvalid) wr_busy_r <= 1'b0;
      end
      if (bvalid && (script_r != 2'd3)) script_r <= script_r + 2'd1;
      if (host_start && (host_sel == H_DOORBELL)) bell_wait_r <= '0;
      else if ((host_owned != '0) && (bell_wait_r != WAIT_W'(WAIT)))
        bell_wait_r <= bell_wait_r + 1'b1;
    end
  end

  assign awvalid = aw_pend_r;
  assign awaddr  = wr_addr_r;
  assign wvalid  = w_pend_r;
  assign wdata   = wr_data_r;

  // ===========================================================================
  // Answer timers for bounded mode
  // ===========================================================================
  // A timer counts while its model could answer and forces the answer at WAIT
  function automatic logic timer_due(input logic [WAIT_W-1:0] timer);
    return BOUNDED && (timer == WAIT_W'(WAIT));
  endfunction

  function automatic logic [WAIT_W-1:0] timer_next(input logic [WAIT_W-1:0] timer,
                                                   input logic possible, input logic taken);
    logic [WAIT_W-1:0] next;
    next = (timer == WAIT_W'(WAIT)) ? timer : timer + 1'b1;
    if (!possible || taken) next = '0;
    return next;
  endfunction

  // ===========================================================================
  // Ingest model
  // ===========================================================================
  logic              acq_r;
  logic [ TAG_W-1:0] acq_tag_r;
  logic [WAIT_W-1:0] acq_wait_r;
  logic [ GAP_W-1:0] gap_r;
  logic              end_now;
  logic              overflow_now;
  logic              end_valid_r;
  logic              end_drop_r;
  logic [ TAG_W-1:0] end_tag_r;
  logic              overflow_r;

  assign frame_start = checking && acq_enable && i_start_req && (gap_r == '0);
  assign overflow_now = acq_r && i_overflow_req && !frame_start && !acq_drop;
  assign end_now = acq_r && !soft_active && (i_end_req || timer_due(
      acq_wait_r
  ) || acq_drop || frame_start || overflow_now);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || soft_active) begin
      acq_r       <= 1'b0;
      acq_tag_r   <= '0;
      acq_wait_r  <= '0;
      end_valid_r <= 1'b0;
      overflow_r  <= 1'b0;
      end_drop_r  <= 1'b0;
      end_tag_r   <= '0;
      gap_r       <= '0;
    end else begin
      end_valid_r <= end_now;
      overflow_r  <= end_now && overflow_now;
      end_drop_r  <= end_now && i_missing_req && !overflow_now && !acq_drop;
      end_tag_r   <= acq_tag_r;
      acq_wait_r  <= timer_next(acq_wait_r, acq_r, end_now);
      if (frame_start) begin
        acq_r     <= start_ok;
        acq_tag_r <= start_tag;
        gap_r     <= GAP_W'(START_GAP);
      end else begin
        if (end_now) acq_r <= 1'b0;
        if (gap_r != '0) gap_r <= gap_r - 1'b1;
      end
    end
  end

  always_comb begin
    frame_end_stat              = '0;
    frame_end_stat.tag          = end_tag_r;
    frame_end_stat.drop_missing = end_drop_r;
  end

  assign frame_end_valid = end_valid_r;
  assign overflow_valid  = overflow_r;
  assign overflow_tag    = end_tag_r;
  assign acquiring       = acq_r;

  // ===========================================================================
  // Cube writer model
  // ===========================================================================
  logic [NUM_CTX-1:0] cube_ended_r;
  logic [ WAIT_W-1:0] cube_wait_r;
  logic               cube_force;
  logic [  TAG_W-1:0] cube_low;

  always_comb begin
    cube_low = '0;
    for (int i = NUM_CTX - 1; i >= 0; i--) if (cube_ended_r[i]) cube_low = TAG_W'(i);
    cube_force      = timer_due(cube_wait_r) && (cube_ended_r != '0);
    cube_done_tag   = cube_force ? cube_low : i_cube_tag;
    cube_done_valid = !soft_active && cube_ended_r[cube_done_tag] && (i_cube_req || cube_force);
    cube_done_err   = DATA_ERR && i_err_req[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || soft_active) begin
      cube_ended_r <= '0;
      cube_wait_r  <= '0;
    end else begin
      cube_wait_r <= timer_next(cube_wait_r, cube_ended_r != '0, cube_done_valid);
      if (cube_done_valid) cube_ended_r[cube_done_tag] <= 1'b0;
      if (end_now) cube_ended_r[acq_tag_r] <= 1'b1;
    end
  end

  // ===========================================================================
  // Descriptor claim and record write model (dma)
  // ===========================================================================
  logic [NUM_CTX-1:0] claim_pend_r;
  logic [ WAIT_W-1:0] claim_wait_r;
  logic               claim_force;
  logic [  TAG_W-1:0] claim_low;
  logic [ WAIT_W-1:0] ready_wait_r;
  logic [ WAIT_W-1:0] done_wait_r;

  always_comb begin
    claim_low = '0;
    for (int i = NUM_CTX - 1; i >= 0; i--) if (claim_pend_r[i]) claim_low = TAG_W'(i);
    claim_force = timer_due(claim_wait_r) && (claim_pend_r != '0);
    claim_done_tag = claim_force ? claim_low : i_claim_tag;
    claim_done_valid = !soft_active && claim_pend_r[claim_done_tag] && (i_claim_req || claim_force);
    if (i_claim_code == 2'd1) claim_status = CLAIM_DESC_ERR;
    else if ((i_claim_code == 2'd2) && RING_ERR) claim_status = CLAIM_RING_ERR;
    else claim_status = CLAIM_OK;

    rec_ready      = !rec_pend_r && !discard_all && (i_rec_ready_req || timer_due(ready_wait_r));
    rec_done_valid = rec_pend_r && !discard_all && (i_rec_done_req || timer_due(done_wait_r));
    rec_done_err   = RING_ERR && i_err_req[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_pend_r <= '0;
      claim_wait_r <= '0;
      rec_pend_r   <= 1'b0;
      rec_idx_r    <= '0;
      ready_wait_r <= '0;
      done_wait_r  <= '0;
    end else begin
      claim_wait_r <= timer_next(claim_wait_r, claim_pend_r != '0, claim_done_valid);
      if (claim_done_valid) claim_pend_r[claim_done_tag] <= 1'b0;
      if (claim_valid) claim_pend_r[claim_tag] <= 1'b1;
      if (soft_active) claim_pend_r <= '0;

      ready_wait_r <= timer_next(ready_wait_r, rec_valid && !rec_pend_r, rec_ready);
      done_wait_r  <= timer_next(done_wait_r, rec_pend_r, rec_done_valid);
      if (rec_take) begin
        rec_pend_r <= 1'b1;
        rec_idx_r  <= rec_index;
      end else if (rec_done_valid) begin
        rec_pend_r <= 1'b0;
      end

      // A soft reset that runs out of time leaves the master idle for good
      if (soft_clear || discard_all) rec_pend_r <= 1'b0;
    end
  end

  // ===========================================================================
  // Pass 1 and ego models
  // ===========================================================================
  logic              p1_busy_r;
  logic              rd_sent_r;
  logic [WAIT_W-1:0] p1_wait_r;
  logic              ego_busy_r;
  logic [WAIT_W-1:0] ego_wait_r;
  logic              p1_go;
  logic              ego_go;

  always_comb begin
    p1_go         = i_idle_req || timer_due(p1_wait_r);
    ego_go        = i_idle_req || timer_due(ego_wait_r);
    rd_done_valid = p1_busy_r && !p1_flush && !rd_sent_r && (i_rd_req || timer_due(p1_wait_r));
    rd_done_err   = DATA_ERR && i_err_req[2];
    p1_done_valid = p1_busy_r && !p1_flush && rd_sent_r && (i_p1_req || timer_due(p1_wait_r));
    p1_done_err   = DATA_ERR && i_err_req[3];
    p1_idle       = !p1_busy_r;

    ego_valid     = ego_busy_r && !p1_flush && (i_ego_req || timer_due(ego_wait_r));
    ego           = '0;
    ego.tag       = ego_tag_r;
    ego_idle      = !ego_busy_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_busy_r  <= 1'b0;
      rd_sent_r  <= 1'b0;
      p1_tag_r   <= '0;
      p1_wait_r  <= '0;
      ego_busy_r <= 1'b0;
      ego_tag_r  <= '0;
      ego_wait_r <= '0;
    end else begin
      p1_wait_r <= timer_next(
          p1_wait_r,
          p1_busy_r,
          rd_done_valid || p1_done_valid || ((p1_flush || soft_active) && p1_go)
      );
      ego_wait_r <= timer_next(
          ego_wait_r, ego_busy_r, ego_valid || ((p1_flush || soft_active) && ego_go)
      );
      if (rd_done_valid) rd_sent_r <= 1'b1;
      if (p1_done_valid || ((p1_flush || soft_active) && p1_go)) p1_busy_r <= 1'b0;
      if (ego_valid || ((p1_flush || soft_active) && ego_go)) ego_busy_r <= 1'b0;
      if (p1_start_valid) begin
        p1_busy_r <= 1'b1;
        rd_sent_r <= 1'b0;
        p1_tag_r  <= p1_start_tag;
      end
      if (ego_start_valid) begin
        ego_busy_r <= 1'b1;
        ego_tag_r  <= ego_start_tag;
      end
    end
  end

  // ===========================================================================
  // Pass 2, grid and output models
  // ===========================================================================
  logic              dbsm_busy_r;
  logic              grid_busy_r;
  logic              out_busy_r;
  logic [WAIT_W-1:0] p2_wait_r;
  logic              p2_go;
  logic              stop2;

  always_comb begin
    stop2           = p2_flush || soft_active;
    p2_go           = i_idle_req || timer_due(p2_wait_r);
    p2_done_valid   = dbsm_busy_r && !stop2 && (i_p2_req || timer_due(p2_wait_r));
    p2_done_err     = DATA_ERR && i_err_req[4];
    grid_done_valid = grid_busy_r && !stop2 && (i_grid_req || timer_due(p2_wait_r));
    out_done_valid  = out_busy_r && !stop2 && (i_out_req || timer_due(p2_wait_r));
    out_done_err    = DATA_ERR && i_err_req[0];
    p2_stat         = '0;
    p2_stat.tag     = p2_tag_r;
    p2_idle         = !dbsm_busy_r && !grid_busy_r;
    dma_idle        = !out_busy_r && (claim_pend_r == '0) && !rec_pend_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dbsm_busy_r <= 1'b0;
      grid_busy_r <= 1'b0;
      out_busy_r  <= 1'b0;
      p2_tag_r    <= '0;
      p2_wait_r   <= '0;
    end else begin
      p2_wait_r <= timer_next(
          p2_wait_r,
          dbsm_busy_r || grid_busy_r || out_busy_r,
          p2_done_valid || grid_done_valid || out_done_valid || (stop2 && p2_go)
      );
      if (p2_done_valid || (stop2 && p2_go)) dbsm_busy_r <= 1'b0;
      if (grid_done_valid || (stop2 && p2_go)) grid_busy_r <= 1'b0;
      if (out_done_valid || (stop2 && p2_go)) out_busy_r <= 1'b0;
      if (p2_start_valid) begin
        dbsm_busy_r <= 1'b1;
        grid_busy_r <= 1'b1;
        out_busy_r  <= 1'b1;
        p2_tag_r    <= p2_start_tag;
      end
    end
  end

  // ===========================================================================
  // Table refresh model
  // ===========================================================================
  logic [2:0] refresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refresh_r <= '0;
    end else begin
      refresh_r <= (refresh_r & ~i_refresh_req) | refresh_valid;
    end
  end

  assign refresh_busy = refresh_r;

  // ===========================================================================
  // Configuration shadow
  // ===========================================================================
  // The committed set and table banks as the host sees them: a COMMIT taken
  // at a frame start makes the staged set and the written banks current
  cfg_t               committed_r;
  logic [        2:0] com_bank_r;
  logic [        2:0] stg_bank_r;
  logic [        2:0] stg_written_r;
  logic               applied;
  logic [        2:0] apply_bank;
  logic               apply_r;
  logic               commit_again;
  logic               start_ok_r;
  logic [  TAG_W-1:0] start_tag_r;
  cfg_t               start_cfg_r;
  logic [        2:0] start_bank_r;
  cfg_t               staged_past_r;
  logic               commit_past_r;
  ctx_t [NUM_CTX-1:0] ctx_past_r;
  logic               fire_staged_pend_r;
  logic               fire_table_pend_r;
  logic               wr_table;
  logic               wr_staged;

  // A COMMIT written in the cycle of the frame start stays pending
  assign commit_again = b_ok && ((wr_sel_r == H_CTRL) || (wr_sel_r == H_COMMIT)) && wr_data_r[1];
  assign applied      = u_ctl.commit_apply;

  always_comb begin
    for (int t = 0; t < 3; t++) apply_bank[t] = stg_written_r[t] ? stg_bank_r[t] : com_bank_r[t];
    wr_table = (wr_sel_r == H_RWIN) || (wr_sel_r == H_DWIN) || (wr_sel_r == H_CAL);
    wr_staged = (wr_sel_r == H_FRAME_SIZE) || (wr_sel_r == H_WATCHDOG) ||
        (wr_sel_r == H_CUBE_BASE0) || (wr_sel_r == H_CHIRP_GAP) || (wr_sel_r == H_CFAR_CTRL) ||
        (wr_sel_r == H_SAT_CTRL) || (wr_sel_r == H_MOUNT_POS) || (wr_sel_r == H_DBS_TOL);
  end

  always_ff @(posedge i_clk) begin
    apply_r            <= applied;
    start_ok_r         <= frame_start && start_ok;
    start_tag_r        <= start_tag;
    start_cfg_r        <= next_cfg;
    start_bank_r       <= applied ? apply_bank : com_bank_r;
    staged_past_r      <= staged_cfg;
    commit_past_r      <= commit_pend;
    ctx_past_r         <= ctx;
    fire_staged_pend_r <= wr_fire && wr_staged && commit_pend;
    fire_table_pend_r  <= wr_fire && wr_table && commit_pend;
    if (!i_rst_n) begin
      committed_r   <= staged_cfg;
      com_bank_r    <= '0;
      stg_bank_r    <= '0;
      stg_written_r <= '0;
    end else begin
      if (applied) begin
        committed_r   <= staged_cfg;
        com_bank_r    <= apply_bank;
        stg_written_r <= '0;
      end
      if (tbl_wr_valid) begin
        stg_bank_r[tbl_wr.sel]    <= tbl_wr.bank;
        stg_written_r[tbl_wr.sel] <= 1'b1;
      end
    end
  end

  // Table bank a live frame reads, by table
  function automatic logic ctx_bank(input ctx_t entry, input tbl_sel_e sel);
    logic bank;
    unique case (sel)
      TBL_RWIN: bank = entry.rwin_bank;
      TBL_DWIN: bank = entry.dwin_bank;
      default:  bank = entry.cal_bank;
    endcase
    return bank;
  endfunction

  logic table_clash;
  always_comb begin
    table_clash = 1'b0;
    for (int i = 0; i < NUM_CTX; i++) begin
      if (ctx[i].valid && (ctx_bank(ctx[i], tbl_wr.sel) == tbl_wr.bank)) table_clash = 1'b1;
    end
  end

  logic ctx_changed;
  always_comb begin
    ctx_changed = 1'b0;
    for (int i = 0; i < NUM_CTX; i++) begin
      if (ctx_past_r[i].valid && ctx[i].valid && (ctx[i] != ctx_past_r[i])) ctx_changed = 1'b1;
    end
  end

  // ===========================================================================
  // Watched frame for bounded liveness
  // ===========================================================================
  logic              watch_r;
  logic              watch_done_r;
  logic [ SEQ_W-1:0] watch_seq_r;
  logic [LIVE_W-1:0] watch_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_r      <= 1'b0;
      watch_done_r <= 1'b0;
      watch_seq_r  <= '0;
      watch_age_r  <= '0;
    end else begin
      if (soft_active) begin
        watch_r <= 1'b0;
      end else if (frame_start && i_watch_req && !watch_r &&
                   (frame_count >= SEQ_W'(WATCH_FROM))) begin
        watch_r     <= 1'b1;
        watch_seq_r <= frame_count;
        watch_age_r <= '0;
      end else if (watch_r) begin
        if (rec_valid && (rec.seq == watch_seq_r)) begin
          watch_r      <= 1'b0;
          watch_done_r <= 1'b1;
        end else if (watch_age_r != LIVE_W'(LIVE_BOUND + 1)) begin
          watch_age_r <= watch_age_r + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties for SymbiYosys
  // ===========================================================================
`ifdef FORMAL
  // Fewer than 2^31 frame starts between resets, so no 32-bit count wraps
  x_frame_count :
  assume property (@(posedge i_clk) !frame_count[SEQ_W-1]);

`ifdef FV_HELP
  // Induction helpers: the host's write and the slave's holding registers agree
  h_host_write :
  assert property (@(posedge i_clk) !checking || (
      (!aw_pend_r || wr_busy_r) && (!w_pend_r || wr_busy_r) &&
      (!u_ctl.u_regs.aw_held_r || (wr_busy_r && !aw_pend_r &&
                                    (u_ctl.u_regs.aw_addr_r == wr_addr_r[AXIL_ADDR_W-1:2]))) &&
      (!u_ctl.u_regs.w_held_r || (wr_busy_r && !w_pend_r && (u_ctl.u_regs.w_data_r == wr_data_r))) &&
      (!bvalid || (wr_busy_r && !aw_pend_r && !w_pend_r && !u_ctl.u_regs.aw_held_r &&
                   !u_ctl.u_regs.w_held_r)) &&
      (!wr_busy_r || ((aw_pend_r || u_ctl.u_regs.aw_held_r || bvalid) &&
                      (w_pend_r || u_ctl.u_regs.w_held_r || bvalid)))));
  h_host_data :
  assert property (@(posedge i_clk) !checking || !wr_busy_r || (
      ((wr_sel_r != H_RING_SIZE) || (wr_data_r <= 32'(RING_MAX))) &&
      ((wr_sel_r != H_DOORBELL) || (wr_data_r[31:9] == '0)) &&
      ((wr_sel_r != H_COMMIT) || (wr_data_r == (CTRL_ENABLE | CTRL_COMMIT))) &&
      ((wr_sel_r != H_CTRL) || ((wr_data_r[31:4] == '0) && (SOFT || !wr_data_r[2])))));
  h_host_addr :
  assert property (@(posedge i_clk) !checking || !wr_busy_r || (wr_addr_r == host_addr(wr_sel_r)));

`endif

`ifdef FV_RING
  // Never owned twice: a claim takes a given descriptor that is not claimed
  a_claim_given :
  assert property (@(posedge i_clk) !checking || !claim_now ||
                   ((ring_head < RING_IDX_W'(size_r)) && given_r[ring_head[SLOT_W-1:0]] &&
                    !claimed_r[ring_head[SLOT_W-1:0]]));
  a_return_claimed :
  assert property (@(posedge i_clk) !checking || !ret_ok ||
                   ((rec_idx_r < RING_IDX_W'(RING_MAX)) && claimed_r[rec_idx_r[SLOT_W-1:0]]));
  a_claim_read_owned :
  assert property (@(posedge i_clk) !checking || !claim_valid ||
                   ((claim_index < RING_IDX_W'(RING_MAX)) && claimed_r[claim_index[SLOT_W-1:0]]));
  a_record_owned :
  assert property (@(posedge i_clk) !checking || !rec_valid ||
                   ((rec_index < RING_IDX_W'(RING_MAX)) && claimed_r[rec_index[SLOT_W-1:0]]));
  // Ring order: one TAIL step and one sequence number per record
  a_record_order :
  assert property (@(posedge i_clk) !checking || !rec_take ||
                   ((rec_index == exp_tail_r) && (rec.seq == exp_seq_r)));
  a_return_order :
  assert property (@(posedge i_clk) !checking || !ret_ok || (rec_idx_r == exp_tail_r));
  a_tail_shadow :
  assert property (@(posedge i_clk) !checking || (ring_tail == exp_tail_r));
  // COUNT plus claimed-not-returned stays within RING_SIZE
  a_ring_bound :
  assert property (@(posedge i_clk) !checking || (ring_count + claimed_count <= size_r));
  a_count_given :
  assert property (@(posedge i_clk) !checking || (ring_count == given_count));
  a_doorbell_room :
  assert property (@(posedge i_clk) !checking || !bell_over);
  a_setup_unclaimed :
  assert property (@(posedge i_clk) !checking || !setup_ok || (claimed_r == '0));
  // A soft reset abandons live frames without records
  a_no_record_in_soft :
  assert property (@(posedge i_clk) !checking || !(rec_take && soft_active));

`ifdef FV_HELP
  // Induction helpers: the shadow tracks recq, and recq tracks the sequencer
  h_ring_size :
  assert property (@(posedge i_clk) !checking || (
      (u_ctl.u_regs.ring_size_r == ((b_ok && (wr_sel_r == H_RING_SIZE)) ?
                                    wr_data_r[RING_CNT_W-1:0] : host_size_r)) &&
      (size_r == u_ctl.u_recq.ring_size_r) &&
      (host_size_r <= RING_CNT_W'(RING_MAX)) && (size_r <= RING_CNT_W'(RING_MAX))));
  h_ring_pulses :
  assert property (@(posedge i_clk) !checking || (
      (u_ctl.u_regs.doorbell_valid_r == bell_ok) && (u_ctl.ring_setup == setup_ok) &&
      (!bell_ok || (u_ctl.u_regs.doorbell_count_r == bell_count))));
  h_ring_counts :
  assert property (@(posedge i_clk) !checking || (
      (claimed_count == u_ctl.u_recq.owed_r) && (exp_seq_r == u_ctl.u_recq.write_seq_r)));
  h_ring_indices :
  assert property (@(posedge i_clk) !checking || ((ring_head == ring_wrap(
      (RING_IDX_W + 2)'(ring_tail) + (RING_IDX_W + 2)'(claimed_count), size_r
  )) && (host_ptr_r == ring_wrap(
      (RING_IDX_W + 2)'(ring_head) + (RING_IDX_W + 2)'(given_count), size_r
  )) && ((size_r == '0) ? ((ring_head == '0) && (ring_tail == '0) && (host_ptr_r == '0) &&
                           (ring_count == '0) && (claimed_count == '0)) :
         ((ring_head < RING_IDX_W'(size_r)) && (ring_tail < RING_IDX_W'(size_r)) &&
          (host_ptr_r < RING_IDX_W'(size_r))))));
  h_ring_arcs :
  assert property (@(posedge i_clk) !checking || ((given_arc == given_r) && (claimed_arc == claimed_r)));
  h_writer_seq :
  assert property (@(posedge i_clk) !checking ||
                   (SEQ_W'(u_ctl.u_recq.owed_r) == u_ctl.u_recq.assigned_seq_r - u_ctl.u_recq.write_seq_r));
  h_writer_index :
  assert property (@(posedge i_clk) !checking || (u_ctl.u_recq.wr_state_r == 2'd0) ||
                   ((rec_index == ring_tail) && (u_ctl.u_recq.owed_r != '0)));
  h_writer_record :
  assert property (@(posedge i_clk) !checking || (u_ctl.u_recq.wr_state_r != 2'd1) ||
                   (rec.seq == u_ctl.u_recq.write_seq_r));
  h_writer_dma :
  assert property (@(posedge i_clk) !checking || (
      (rec_pend_r == (u_ctl.u_recq.wr_state_r == 2'd2)) && (!rec_pend_r || (rec_idx_r == rec_index))));
  h_writer_source :
  assert property (@(posedge i_clk) !checking || (u_ctl.u_recq.wr_state_r == 2'd0) ||
                   ((u_ctl.u_recq.src_r == 2'd0) && ctx[u_ctl.u_recq.src_tag_r].valid) ||
                   ((u_ctl.u_recq.src_r == 2'd1) && (u_ctl.u_recq.queue_count_r != '0)) ||
                   ((u_ctl.u_recq.src_r == 2'd2) && (u_ctl.u_recq.run_count_r != '0)));
  h_fatal_timeout :
  assert property (@(posedge i_clk) !checking || (fatal_timeout == 24'h10_0000));
  h_hard_reset :
  assert property (@(posedge i_clk) !checking || !discard_all || (
      (u_ctl.u_recq.wr_state_r == 2'd0) && !rec_pend_r && (u_ctl.u_recq.owed_r == '0) &&
      (u_ctl.u_recq.waiting_r == '0) && (u_ctl.live_count == '0) &&
      (u_ctl.u_recq.queue_count_r == '0) && (u_ctl.u_recq.run_count_r == '0)));
  h_ctx_records :
  assert property (@(posedge i_clk) !checking || (
      (!ctx[0].valid || (u_ctl.u_seq.rec_r[0].seq == ctx[0].seq)) &&
      (!ctx[1].valid || (u_ctl.u_seq.rec_r[1].seq == ctx[1].seq)) &&
      (!ctx[2].valid || (u_ctl.u_seq.rec_r[2].seq == ctx[2].seq)) &&
      (!ctx[3].valid || (u_ctl.u_seq.rec_r[3].seq == ctx[3].seq))));
  h_ring_records :
  assert property (@(posedge i_clk) !checking || (
      (u_ctl.u_recq.run_count_r <= frame_count) && (u_ctl.u_recq.waiting_r <= frame_count) &&
      (u_ctl.u_recq.queue_count_r <= 5'd16) &&
      (SEQ_W'(u_ctl.u_recq.owed_r) + u_ctl.u_recq.waiting_r ==
       SEQ_W'(u_ctl.live_count) + SEQ_W'(u_ctl.u_recq.queue_count_r) + u_ctl.u_recq.run_count_r)));
`endif
`endif

`ifdef FV_SHADOW
  // The set a frame takes is the whole committed set or the whole staged set
  a_start_whole_set :
  assert property (@(posedge i_clk) !checking || !frame_start ||
                   (next_cfg == (applied ? staged_cfg : committed_r)));
  a_apply_at_start :
  assert property (@(posedge i_clk) !checking || !applied || (frame_start && commit_pend));
  a_commit_kept :
  assert property (@(posedge i_clk) !checking || !commit_past_r || commit_pend || apply_r);
  a_commit_cleared :
  assert property (@(posedge i_clk) !checking || !apply_r || !commit_pend || commit_again);
  a_start_banks :
  assert property (@(posedge i_clk) !checking || !start_ok_r ||
                   ({ctx[start_tag_r].cal_bank, ctx[start_tag_r].dwin_bank,
                     ctx[start_tag_r].rwin_bank} == start_bank_r));
  a_ctx_takes_set :
  assert property (@(posedge i_clk) !checking || !start_ok_r ||
                   (ctx[start_tag_r].valid && (ctx[start_tag_r].cfg == start_cfg_r)));
  a_ctx_stable :
  assert property (@(posedge i_clk) !checking || !ctx_changed);
  // Staged and table writes while COMMIT is pending change nothing
  a_staged_frozen :
  assert property (@(posedge i_clk) !checking || !commit_past_r || (staged_cfg == staged_past_r));
  a_staged_refused :
  assert property (@(posedge i_clk) !checking || !fire_staged_pend_r ||
                   (bvalid && (bresp == RESP_SLVERR)));
  a_table_refused :
  assert property (@(posedge i_clk) !checking || !fire_table_pend_r ||
                   (bvalid && (bresp == RESP_SLVERR) && !tbl_wr_valid));
  a_table_bank_free :
  assert property (@(posedge i_clk) !checking || !tbl_wr_valid || !table_clash);

`ifdef FV_HELP
  // Induction helpers: the shadows track the sequencer and the table banks
  h_committed :
  assert property (@(posedge i_clk) !checking || (committed_r == u_ctl.u_seq.cur_cfg_r));
  h_banks :
  assert property (@(posedge i_clk) !checking || ((com_bank_r == u_ctl.u_tbl.active_r) &&
                   (stg_written_r == u_ctl.u_tbl.written_r) &&
                   ((stg_written_r & (stg_bank_r ^ ~com_bank_r)) == '0)));
`endif
`endif


`ifdef FV_LIVE
  // Every frame start yields its record request within LIVE_BOUND cycles
  a_record_requested :
  assert property (@(posedge i_clk) !checking || !watch_r || (watch_age_r <= LIVE_W'(LIVE_BOUND)));
  c_record_requested :
  cover property (@(posedge i_clk) checking && watch_done_r);
`endif

`ifdef FV_SLOW
  // Every unit takes its full WAIT cycles and the host writes only doorbells
  x_slow_units :
  assume property (@(posedge i_clk) !(i_end_req || i_cube_req || i_claim_req || i_rd_req ||
                                      i_p1_req || i_ego_req || i_p2_req || i_grid_req ||
                                      i_out_req || i_idle_req || i_rec_ready_req ||
                                      i_rec_done_req || i_host_go));
`endif

`ifdef FV_WRAP
  // Records of frames that ran through every stage
  logic [RING_CNT_W-1:0] kept_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) kept_count_r <= '0;
    else if (rec_take && !rec.dropped && (kept_count_r != '1)) kept_count_r <= kept_count_r + 1'b1;
  end

  // First claim of a descriptor the ring has used and returned before, after
  // frames that were processed and not dropped. With every unit at its full
  // delay the step found is the latest first wrap after the shortest start
  // sequence. The task expects this to fail and reads the step of the first
  // wrap from the trace, because abc finds it much faster than a cover run.
  a_ring_wrap_search :
  assert property (@(posedge i_clk) !checking || !(claim_now && (exp_seq_r == SEQ_W'(LIVE_RING)) &&
                                                   (kept_count_r >= RING_CNT_W'(LIVE_RING))));
`endif
`endif

  logic unused_fv;
  assign unused_fv = ^{arready, rvalid, rdata, rresp, irq, refresh_bank, can_speed, can_speed_ts,
                       can_yaw, can_yaw_ts, soft_reset, discard_all, fatal_timeout, ego_time,
                       grid_restart, frame_time, out_flush, ring_base, ring_room,
                       i_watch_req};

endmodule
