// =============================================================================
// tdbs_ctl_regs.sv : AXI4-Lite register file and status
// =============================================================================

module tdbs_ctl_regs
  import tdbs_pkg::*;
#(
    localparam int RING_CNT_W = RING_IDX_W + 1,
    localparam int IRQ_W      = 6
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // AXI4-Lite slave
    input  logic                      i_s_axil_awvalid,
    output logic                      o_s_axil_awready,
    input  logic    [AXIL_ADDR_W-1:0] i_s_axil_awaddr,
    input  logic    [            2:0] i_s_axil_awprot,
    input  logic                      i_s_axil_wvalid,
    output logic                      o_s_axil_wready,
    input  logic    [AXIL_DATA_W-1:0] i_s_axil_wdata,
    input  logic    [            3:0] i_s_axil_wstrb,
    output logic                      o_s_axil_bvalid,
    input  logic                      i_s_axil_bready,
    output logic    [            1:0] o_s_axil_bresp,
    input  logic                      i_s_axil_arvalid,
    output logic                      o_s_axil_arready,
    input  logic    [AXIL_ADDR_W-1:0] i_s_axil_araddr,
    input  logic    [            2:0] i_s_axil_arprot,
    output logic                      o_s_axil_rvalid,
    input  logic                      i_s_axil_rready,
    output logic    [AXIL_DATA_W-1:0] o_s_axil_rdata,
    output logic    [            1:0] o_s_axil_rresp,
    // Staged set and control
    output cfg_t                      o_staged_cfg,
    output logic                      o_commit_pend,
    input  logic                      i_commit_apply,
    output logic                      o_acq_enable,
    output logic    [           23:0] o_fatal_timeout,
    // CAN values
    output logic    [           31:0] o_can_speed,
    output logic    [     TIME_W-1:0] o_can_speed_ts,
    output logic    [           31:0] o_can_yaw,
    output logic    [     TIME_W-1:0] o_can_yaw_ts,
    // Tables
    input  logic    [            2:0] i_tbl_refuse,
    input  logic    [            2:0] i_tbl_staging,
    output logic                      o_tbl_wr_valid,
    output tbl_wr_t                   o_tbl_wr,
    // Ring
    output logic                      o_ring_setup,
    output logic                      o_ring_setup_nxt,
    output logic    [ AXI_ADDR_W-1:0] o_ring_base,
    output logic    [ RING_CNT_W-1:0] o_ring_size,
    output logic                      o_doorbell_valid,
    output logic    [ RING_CNT_W-1:0] o_doorbell_count,
    input  logic    [ RING_CNT_W-1:0] i_ring_room,
    input  logic                      i_ring_busy,
    input  logic    [ RING_IDX_W-1:0] i_ring_head,
    input  logic    [ RING_IDX_W-1:0] i_ring_tail,
    input  logic    [ RING_CNT_W-1:0] i_ring_count,
    // Errors
    input  logic                      i_fatal,
    input  logic                      i_ring_err_valid,
    input  logic    [            8:0] i_ring_err_info,
    output logic                      o_ring_error,
    // Soft reset
    input  logic                      i_drain_idle,
    output logic                      o_soft_active,
    output logic                      o_soft_clear,
    output logic                      o_hard_reset,
    // Status
    input  logic                      i_table_busy,
    input  logic                      i_acquiring,
    input  logic                      i_processing,
    input  logic    [            2:0] i_live_count,
    input  logic                      i_chirp_start,
    input  logic    [           31:0] i_frame_count,
    input  logic    [           31:0] i_drop_count,
    input  logic    [      IRQ_W-1:0] i_irq_set,
    output logic                      o_irq
);

  // ===========================================================================
  // Register map
  // ===========================================================================
  localparam int WORD_W = AXIL_ADDR_W - 2;

  localparam logic [WORD_W-1:0] A_ID = WORD_W'('h000 >> 2);
  localparam logic [WORD_W-1:0] A_VERSION = WORD_W'('h004 >> 2);
  localparam logic [WORD_W-1:0] A_CTRL = WORD_W'('h008 >> 2);
  localparam logic [WORD_W-1:0] A_STATUS = WORD_W'('h00C >> 2);
  localparam logic [WORD_W-1:0] A_IRQ_STATUS = WORD_W'('h010 >> 2);
  localparam logic [WORD_W-1:0] A_IRQ_ENABLE = WORD_W'('h014 >> 2);
  localparam logic [WORD_W-1:0] A_RING_DOORBELL = WORD_W'('h018 >> 2);
  localparam logic [WORD_W-1:0] A_RING_STATUS = WORD_W'('h01C >> 2);
  localparam logic [WORD_W-1:0] A_RING_BASE_LO = WORD_W'('h020 >> 2);
  localparam logic [WORD_W-1:0] A_RING_BASE_HI = WORD_W'('h024 >> 2);
  localparam logic [WORD_W-1:0] A_RING_SIZE = WORD_W'('h028 >> 2);
  localparam logic [WORD_W-1:0] A_FATAL_TIMEOUT = WORD_W'('h02C >> 2);
  localparam logic [WORD_W-1:0] A_FRAME_COUNT = WORD_W'('h030 >> 2);
  localparam logic [WORD_W-1:0] A_DROP_COUNT = WORD_W'('h034 >> 2);
  localparam logic [WORD_W-1:0] A_RING_ERROR_INFO = WORD_W'('h038 >> 2);
  localparam logic [WORD_W-1:0] A_NO_RING_COUNT = WORD_W'('h03C >> 2);
  localparam logic [WORD_W-1:0] A_CAN_SPEED_TS_LO = WORD_W'('h100 >> 2);
  localparam logic [WORD_W-1:0] A_CAN_SPEED_TS_HI = WORD_W'('h104 >> 2);
  localparam logic [WORD_W-1:0] A_CAN_SPEED = WORD_W'('h108 >> 2);
  localparam logic [WORD_W-1:0] A_CAN_YAW_TS_LO = WORD_W'('h10C >> 2);
  localparam logic [WORD_W-1:0] A_CAN_YAW_TS_HI = WORD_W'('h110 >> 2);
  localparam logic [WORD_W-1:0] A_CAN_YAW = WORD_W'('h114 >> 2);

  localparam logic [31:0] ID_VALUE = 32'h5444_4253;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [23:0] FATAL_TIMEOUT_RESET = 24'h10_0000;
  localparam logic [RING_CNT_W-1:0] RING_MAX = RING_CNT_W'(256);

  // Table windows: word index bits 13:0 of the byte address 0x1000 to 0x1FFC
  localparam logic [3:0] TBL_PAGE = 4'h1;
  localparam int unsigned CAL_WORDS = 12;

  // CTRL bits
  localparam int C_ENABLE = 0;
  localparam int C_COMMIT = 1;
  localparam int C_SOFT_RESET = 2;
  localparam int C_RING_SETUP = 3;

  // IRQ bits
  localparam int I_RING_ERROR = 3;
  localparam int I_FATAL = 4;
  localparam int I_TABLE_BUSY = 5;

  // Soft reset holds at least this long so every unit sees the level
  localparam logic [23:0] SOFT_MIN_CYCLES = 24'd4;

  // ===========================================================================
  // State
  // ===========================================================================
  logic                      aw_held_r;
  logic    [     WORD_W-1:0] aw_addr_r;
  logic                      w_held_r;
  logic    [AXIL_DATA_W-1:0] w_data_r;
  logic                      bvalid_r;
  logic    [            1:0] bresp_r;
  logic                      ar_held_r;
  logic    [     WORD_W-1:0] ar_addr_r;
  logic                      rvalid_r;
  logic    [AXIL_DATA_W-1:0] rdata_r;

  logic                      enable_r;
  logic                      enable_nxt;
  logic                      commit_r;
  logic                      commit_nxt;
  logic    [      IRQ_W-1:0] irq_status_r;
  logic    [      IRQ_W-1:0] irq_status_nxt;
  logic    [      IRQ_W-1:0] irq_enable_r;
  logic    [      IRQ_W-1:0] irq_enable_nxt;
  logic    [           31:0] ring_base_lo_r;
  logic    [           31:0] ring_base_lo_nxt;
  logic    [            7:0] ring_base_hi_r;
  logic    [            7:0] ring_base_hi_nxt;
  logic    [ RING_CNT_W-1:0] ring_size_r;
  logic    [ RING_CNT_W-1:0] ring_size_nxt;
  logic    [           23:0] fatal_timeout_r;
  logic    [           23:0] fatal_timeout_nxt;

  logic    [           31:0] can_speed_r;
  logic    [           31:0] can_speed_nxt;
  logic    [     TIME_W-1:0] can_speed_ts_r;
  logic    [     TIME_W-1:0] can_speed_ts_nxt;
  logic    [     TIME_W-1:0] can_speed_shadow_r;
  logic    [     TIME_W-1:0] can_speed_shadow_nxt;
  logic    [           31:0] can_yaw_r;
  logic    [           31:0] can_yaw_nxt;
  logic    [     TIME_W-1:0] can_yaw_ts_r;
  logic    [     TIME_W-1:0] can_yaw_ts_nxt;
  logic    [     TIME_W-1:0] can_yaw_shadow_r;
  logic    [     TIME_W-1:0] can_yaw_shadow_nxt;

  logic                      fatal_r;
  logic                      fatal_nxt;
  logic                      ring_error_r;
  logic                      ring_error_nxt;
  logic    [            8:0] ring_error_info_r;
  logic    [            8:0] ring_error_info_nxt;
  logic                      soft_active_r;
  logic                      soft_active_nxt;
  logic    [           23:0] soft_count_r;
  logic    [           23:0] soft_count_nxt;
  logic                      hard_reset_r;
  logic                      hard_reset_nxt;
  logic                      acq_enable_r;
  logic                      acq_enable_nxt;
  logic                      ring_ready_r;
  logic                      ring_ready_nxt;
  logic    [           15:0] no_ring_count_r;
  logic    [           15:0] no_ring_count_nxt;

  logic                      tbl_wr_valid_r;
  logic                      tbl_wr_valid_nxt;
  tbl_wr_t                   tbl_wr_r;
  tbl_wr_t                   tbl_wr_nxt;
  logic                      ring_setup_r;
  logic                      ring_setup_nxt;
  logic                      doorbell_valid_r;
  logic                      doorbell_valid_nxt;
  logic    [ RING_CNT_W-1:0] doorbell_count_r;
  logic    [ RING_CNT_W-1:0] doorbell_count_nxt;

  // ===========================================================================
  // AXI4-Lite handshakes
  // ===========================================================================
  logic                      aw_take;
  logic                      w_take;
  logic                      ar_take;
  logic                      wr_fire;
  logic                      rd_fire;
  logic                      wr_refuse;
  logic                      wr_hold;

  // Readies are gated with the reset directly, so nothing is accepted while
  // i_rst_n is low and a transfer can be taken in the first cycle after it.
  assign o_s_axil_awready = i_rst_n && !aw_held_r && !bvalid_r;
  assign o_s_axil_wready  = i_rst_n && !w_held_r && !bvalid_r;
  assign o_s_axil_arready = i_rst_n && !ar_held_r && !rvalid_r;

  assign aw_take          = i_s_axil_awvalid && o_s_axil_awready;
  assign w_take           = i_s_axil_wvalid && o_s_axil_wready;
  assign ar_take          = i_s_axil_arvalid && o_s_axil_arready;
  assign wr_fire          = aw_held_r && w_held_r && !bvalid_r && !wr_hold;
  assign rd_fire          = ar_held_r && !rvalid_r;

  assign o_s_axil_bvalid  = bvalid_r;
  assign o_s_axil_bresp   = bresp_r;
  assign o_s_axil_rvalid  = rvalid_r;
  assign o_s_axil_rdata   = rdata_r;
  assign o_s_axil_rresp   = RESP_OKAY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      bvalid_r  <= 1'b0;
      bresp_r   <= RESP_OKAY;
      ar_held_r <= 1'b0;
      rvalid_r  <= 1'b0;
    end else begin
      if (aw_take) aw_held_r <= 1'b1;
      else if (wr_fire) aw_held_r <= 1'b0;

      if (w_take) w_held_r <= 1'b1;
      else if (wr_fire) w_held_r <= 1'b0;

      if (wr_fire) begin
        bvalid_r <= 1'b1;
        bresp_r  <= wr_refuse ? RESP_SLVERR : RESP_OKAY;
      end else if (i_s_axil_bready) begin
        bvalid_r <= 1'b0;
      end

      if (ar_take) ar_held_r <= 1'b1;
      else if (rd_fire) ar_held_r <= 1'b0;

      if (rd_fire) rvalid_r <= 1'b1;
      else if (i_s_axil_rready) rvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) aw_addr_r <= i_s_axil_awaddr[AXIL_ADDR_W-1:2];
    if (w_take) w_data_r <= i_s_axil_wdata;
    if (ar_take) ar_addr_r <= i_s_axil_araddr[AXIL_ADDR_W-1:2];
  end

  // Protection and byte strobes do not change the register map
  logic unused_axil;
  assign unused_axil = ^{i_s_axil_awprot, i_s_axil_wstrb, i_s_axil_arprot, i_s_axil_awaddr[1:0],
                         i_s_axil_araddr[1:0]};

  // ===========================================================================
  // Write decode
  // ===========================================================================
  logic     [WORD_W-1:0] wr_word;
  logic     [      31:0] wd;
  logic                  wr_table;
  logic                  wr_reg;
  logic                  wr_staged;
  tbl_sel_e              wr_tbl_sel;
  logic                  wr_tbl_hit;
  logic     [       8:0] wr_tbl_index;
  logic                  ring_setup_ok;
  logic                  staged_refused;
  logic                  table_refused;
  logic                  ctrl_refused;
  logic                  doorbell_refused;

  always_comb begin
    wr_word      = aw_addr_r;
    wd           = w_data_r;
    wr_table     = aw_addr_r[13:10] == TBL_PAGE;
    wr_reg       = aw_addr_r[13:10] == 4'h0;

    // Tables by 2-KB and 1-KB windows
    wr_tbl_sel   = TBL_RWIN;
    wr_tbl_hit   = 1'b0;
    wr_tbl_index = aw_addr_r[8:0];
    if (!aw_addr_r[9]) begin
      wr_tbl_sel = TBL_RWIN;
      wr_tbl_hit = wr_table;
    end else if (!aw_addr_r[8]) begin
      wr_tbl_sel   = TBL_DWIN;
      wr_tbl_hit   = wr_table;
      wr_tbl_index = {1'b0, aw_addr_r[7:0]};
    end else begin
      wr_tbl_sel   = TBL_CAL;
      wr_tbl_hit   = wr_table && (aw_addr_r[7:0] < 8'(CAL_WORDS));
      wr_tbl_index = {1'b0, aw_addr_r[7:0]};
    end

    // A chirp start of the cycle before may start a frame that ctl sees only
    // next cycle, so it counts as a live frame while frames may start
    ring_setup_ok = !i_ring_busy && !(i_chirp_start && acq_enable_r) && !soft_active_r &&
        !hard_reset_r && (ring_size_r != '0) && (ring_size_r <= RING_MAX) &&
        (ring_base_lo_r[6:0] == '0);

    staged_refused = wr_staged && commit_r;
    table_refused = wr_tbl_hit && (commit_r || i_tbl_refuse[wr_tbl_sel]);
    ctrl_refused = wr_reg && (wr_word == A_CTRL) && wd[C_RING_SETUP] && !ring_setup_ok;
    // A doorbell during a soft reset or before RING_SETUP would be wiped by
    // the next ring clear without an error
    doorbell_refused = wr_reg && (wr_word == A_RING_DOORBELL) &&
        ((wd[RING_CNT_W-1:0] > i_ring_room) || soft_active_r || hard_reset_r || !ring_ready_r);

    wr_refuse = staged_refused || table_refused || ctrl_refused || doorbell_refused;
  end

  // A staged or table write meeting a pending COMMIT waits until the chirp
  // starts of the last two cycles have reached the sequencer, because one of
  // them may start the frame that takes the commit
  logic chirp_prev_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) chirp_prev_r <= 1'b0;
    else chirp_prev_r <= i_chirp_start;
  end

  assign wr_hold = commit_r && (wr_staged || wr_tbl_hit) && (i_chirp_start || chirp_prev_r);

  // ===========================================================================
  // Register updates
  // ===========================================================================
  logic wr_ok;
  logic soft_request;

  always_comb begin
    wr_ok                = wr_fire && !wr_refuse;

    enable_nxt           = enable_r;
    commit_nxt           = commit_r && !i_commit_apply;
    irq_enable_nxt       = irq_enable_r;
    ring_base_lo_nxt     = ring_base_lo_r;
    ring_base_hi_nxt     = ring_base_hi_r;
    ring_size_nxt        = ring_size_r;
    fatal_timeout_nxt    = fatal_timeout_r;
    can_speed_nxt        = can_speed_r;
    can_speed_ts_nxt     = can_speed_ts_r;
    can_speed_shadow_nxt = can_speed_shadow_r;
    can_yaw_nxt          = can_yaw_r;
    can_yaw_ts_nxt       = can_yaw_ts_r;
    can_yaw_shadow_nxt   = can_yaw_shadow_r;
    tbl_wr_valid_nxt     = 1'b0;
    tbl_wr_nxt           = tbl_wr_r;
    ring_setup_nxt       = 1'b0;
    doorbell_valid_nxt   = 1'b0;
    doorbell_count_nxt   = doorbell_count_r;
    soft_request         = 1'b0;

    if (wr_ok && wr_reg) begin
      unique case (wr_word)
        A_CTRL: begin
          enable_nxt = wd[C_ENABLE];
          if (wd[C_COMMIT]) commit_nxt = 1'b1;
          soft_request   = wd[C_SOFT_RESET] && !hard_reset_r;
          ring_setup_nxt = wd[C_RING_SETUP];
        end
        A_IRQ_ENABLE:      irq_enable_nxt = wd[IRQ_W-1:0];
        A_RING_DOORBELL: begin
          doorbell_valid_nxt = wd[RING_CNT_W-1:0] != '0;
          doorbell_count_nxt = wd[RING_CNT_W-1:0];
        end
        A_RING_BASE_LO:    ring_base_lo_nxt = wd;
        A_RING_BASE_HI:    ring_base_hi_nxt = wd[7:0];
        A_RING_SIZE:       ring_size_nxt = wd[RING_CNT_W-1:0];
        A_FATAL_TIMEOUT:   fatal_timeout_nxt = wd[23:0];
        A_CAN_SPEED_TS_LO: can_speed_shadow_nxt[31:0] = wd;
        A_CAN_SPEED_TS_HI: can_speed_shadow_nxt[63:32] = wd;
        A_CAN_SPEED: begin
          can_speed_nxt    = wd;
          can_speed_ts_nxt = can_speed_shadow_r;
        end
        A_CAN_YAW_TS_LO:   can_yaw_shadow_nxt[31:0] = wd;
        A_CAN_YAW_TS_HI:   can_yaw_shadow_nxt[63:32] = wd;
        A_CAN_YAW: begin
          can_yaw_nxt    = wd;
          can_yaw_ts_nxt = can_yaw_shadow_r;
        end
        default:           ;
      endcase
    end

    if (wr_ok && wr_tbl_hit) begin
      tbl_wr_valid_nxt = 1'b1;
      tbl_wr_nxt.sel   = wr_tbl_sel;
      tbl_wr_nxt.bank  = i_tbl_staging[wr_tbl_sel];
      tbl_wr_nxt.index = wr_tbl_index;
      tbl_wr_nxt.data  = wd;
    end
  end

  // ===========================================================================
  // Staged set
  // ===========================================================================
  cfg_t        staged;
  logic [31:0] staged_rd_value;

  tdbs_ctl_staged u_staged (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_wr_ok   (wr_ok),
      .i_wr_word (aw_addr_r),
      .i_wr_data (w_data_r),
      .o_wr_hit  (wr_staged),
      .i_rd_word (ar_addr_r),
      .o_rd_value(staged_rd_value),
      .o_staged  (staged)
  );

  // ===========================================================================
  // Errors, soft reset and interrupts
  // ===========================================================================
  logic soft_done;
  logic soft_expired;
  logic irq_w1c;

  always_comb begin
    soft_done = soft_active_r && (soft_count_r >= SOFT_MIN_CYCLES) && i_drain_idle;
    soft_expired = soft_active_r && !soft_done && (fatal_timeout_r != '0) &&
        (soft_count_r >= fatal_timeout_r);
    soft_count_nxt = soft_active_r ? soft_count_r + 24'd1 : 24'd0;
    hard_reset_nxt = hard_reset_r || soft_expired;
    soft_active_nxt = (soft_active_r || soft_request) && !soft_done && !soft_expired;
  end

  always_comb begin
    // A dma fatal level is ignored while its own soft reset clears it, and
    // after an expired drain, whose lost response keeps the timer expired
    fatal_nxt = fatal_r || (i_fatal && !soft_active_r && !hard_reset_r);
    ring_error_nxt = ring_error_r;
    ring_error_info_nxt = ring_error_info_r;
    if (i_ring_err_valid && !ring_error_r && !soft_active_r) begin
      ring_error_nxt      = 1'b1;
      ring_error_info_nxt = i_ring_err_info;
    end
    if (ring_setup_nxt) ring_error_nxt = 1'b0;
    if (soft_done || soft_expired) begin
      fatal_nxt           = 1'b0;
      ring_error_nxt      = 1'b0;
      ring_error_info_nxt = '0;
    end
    acq_enable_nxt = enable_nxt && ring_ready_nxt && !soft_active_nxt && !fatal_nxt &&
        !ring_error_nxt && !hard_reset_nxt;
  end

  // ===========================================================================
  // Ring lock-out
  // ===========================================================================
  always_comb begin
    ring_ready_nxt = ring_ready_r || ring_setup_nxt;
    no_ring_count_nxt = no_ring_count_r;
    if (i_chirp_start && enable_r && !ring_ready_r && (no_ring_count_r != '1)) begin
      no_ring_count_nxt = no_ring_count_r + 16'd1;
    end
    if (soft_done || soft_expired) begin
      ring_ready_nxt    = 1'b0;
      no_ring_count_nxt = '0;
    end
  end

  always_comb begin
    // A cause in the same cycle as the clear leaves its bit set
    irq_w1c = wr_ok && wr_reg && (wr_word == A_IRQ_STATUS);
    irq_status_nxt = irq_status_r & ~(irq_w1c ? wd[IRQ_W-1:0] : '0);
    irq_status_nxt = irq_status_nxt | i_irq_set;
    irq_status_nxt[I_RING_ERROR] = irq_status_nxt[I_RING_ERROR] || (ring_error_nxt && !ring_error_r);
    irq_status_nxt[I_FATAL] = irq_status_nxt[I_FATAL] || (fatal_nxt && !fatal_r);
    irq_status_nxt[I_TABLE_BUSY] = irq_status_nxt[I_TABLE_BUSY] ||
        (wr_fire && (staged_refused || table_refused));
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r           <= 1'b0;
      commit_r           <= 1'b0;
      irq_status_r       <= '0;
      irq_enable_r       <= '0;
      ring_base_lo_r     <= '0;
      ring_base_hi_r     <= '0;
      ring_size_r        <= '0;
      fatal_timeout_r    <= FATAL_TIMEOUT_RESET;
      can_speed_r        <= '0;
      can_speed_ts_r     <= '0;
      can_speed_shadow_r <= '0;
      can_yaw_r          <= '0;
      can_yaw_ts_r       <= '0;
      can_yaw_shadow_r   <= '0;
      fatal_r            <= 1'b0;
      ring_error_r       <= 1'b0;
      ring_error_info_r  <= '0;
      soft_active_r      <= 1'b0;
      soft_count_r       <= '0;
      hard_reset_r       <= 1'b0;
      acq_enable_r       <= 1'b0;
      ring_ready_r       <= 1'b0;
      no_ring_count_r    <= '0;
      tbl_wr_valid_r     <= 1'b0;
      tbl_wr_r           <= '0;
      ring_setup_r       <= 1'b0;
      doorbell_valid_r   <= 1'b0;
      doorbell_count_r   <= '0;
    end else begin
      enable_r           <= enable_nxt;
      commit_r           <= commit_nxt;
      irq_status_r       <= irq_status_nxt;
      irq_enable_r       <= irq_enable_nxt;
      ring_base_lo_r     <= ring_base_lo_nxt;
      ring_base_hi_r     <= ring_base_hi_nxt;
      ring_size_r        <= ring_size_nxt;
      fatal_timeout_r    <= fatal_timeout_nxt;
      can_speed_r        <= can_speed_nxt;
      can_speed_ts_r     <= can_speed_ts_nxt;
      can_speed_shadow_r <= can_speed_shadow_nxt;
      can_yaw_r          <= can_yaw_nxt;
      can_yaw_ts_r       <= can_yaw_ts_nxt;
      can_yaw_shadow_r   <= can_yaw_shadow_nxt;
      fatal_r            <= fatal_nxt;
      ring_error_r       <= ring_error_nxt;
      ring_error_info_r  <= ring_error_info_nxt;
      soft_active_r      <= soft_active_nxt;
      soft_count_r       <= soft_count_nxt;
      hard_reset_r       <= hard_reset_nxt;
      acq_enable_r       <= acq_enable_nxt;
      ring_ready_r       <= ring_ready_nxt;
      no_ring_count_r    <= no_ring_count_nxt;
      tbl_wr_valid_r     <= tbl_wr_valid_nxt;
      tbl_wr_r           <= tbl_wr_nxt;
      ring_setup_r       <= ring_setup_nxt;
      doorbell_valid_r   <= doorbell_valid_nxt;
      doorbell_count_r   <= doorbell_count_nxt;
    end
  end

  // ===========================================================================
  // Read mux
  // ===========================================================================
  logic [WORD_W-1:0] rd_word;
  logic [      31:0] rd_value;
  logic [      31:0] status_word;

  always_comb begin
    status_word       = '0;
    status_word[0]    = fatal_r;
    status_word[1]    = ring_error_r;
    status_word[2]    = commit_r;
    status_word[3]    = soft_active_r;
    status_word[4]    = i_table_busy;
    status_word[5]    = i_acquiring;
    status_word[6]    = i_processing;
    status_word[7]    = hard_reset_r;
    status_word[10:8] = i_live_count;
    status_word[11]   = ring_ready_r;

    rd_word           = ar_addr_r;
    rd_value          = '0;
    if (ar_addr_r[13:10] == 4'h0) begin
      unique case (rd_word)
        A_ID: rd_value = ID_VALUE;
        A_VERSION: rd_value = VERSION_VALUE;
        A_CTRL: rd_value = {28'd0, 1'b0, soft_active_r, commit_r, enable_r};
        A_STATUS: rd_value = status_word;
        A_IRQ_STATUS: rd_value = 32'(irq_status_r);
        A_IRQ_ENABLE: rd_value = 32'(irq_enable_r);
        A_RING_STATUS: rd_value = {7'd0, i_ring_count, i_ring_tail, i_ring_head};
        A_RING_BASE_LO: rd_value = ring_base_lo_r;
        A_RING_BASE_HI: rd_value = {24'd0, ring_base_hi_r};
        A_RING_SIZE: rd_value = 32'(ring_size_r);
        A_FATAL_TIMEOUT: rd_value = {8'd0, fatal_timeout_r};
        A_FRAME_COUNT: rd_value = i_frame_count;
        A_DROP_COUNT: rd_value = i_drop_count;
        A_RING_ERROR_INFO: rd_value = {23'd0, ring_error_info_r};
        A_NO_RING_COUNT: rd_value = {16'd0, no_ring_count_r};
        A_CAN_SPEED_TS_LO: rd_value = can_speed_ts_r[31:0];
        A_CAN_SPEED_TS_HI: rd_value = can_speed_ts_r[63:32];
        A_CAN_SPEED: rd_value = can_speed_r;
        A_CAN_YAW_TS_LO: rd_value = can_yaw_ts_r[31:0];
        A_CAN_YAW_TS_HI: rd_value = can_yaw_ts_r[63:32];
        A_CAN_YAW: rd_value = can_yaw_r;
        default: rd_value = staged_rd_value;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_fire) rdata_r <= rd_value;
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_staged_cfg     = staged;
  assign o_commit_pend    = commit_r;
  assign o_acq_enable     = acq_enable_r;
  assign o_fatal_timeout  = fatal_timeout_r;
  assign o_can_speed      = can_speed_r;
  assign o_can_speed_ts   = can_speed_ts_r;
  assign o_can_yaw        = can_yaw_r;
  assign o_can_yaw_ts     = can_yaw_ts_r;
  assign o_tbl_wr_valid   = tbl_wr_valid_r;
  assign o_tbl_wr         = tbl_wr_r;
  assign o_ring_setup     = ring_setup_r;
  assign o_ring_setup_nxt = ring_setup_nxt;
  assign o_ring_base      = {ring_base_hi_r, ring_base_lo_r};
  assign o_ring_size      = ring_size_r;
  assign o_doorbell_valid = doorbell_valid_r;
  assign o_doorbell_count = doorbell_count_r;
  assign o_ring_error     = ring_error_r;
  assign o_soft_active    = soft_active_r;
  assign o_soft_clear     = soft_active_r && !soft_active_nxt;
  assign o_hard_reset     = hard_reset_r;
  assign o_irq            = |(irq_status_r & irq_enable_r);

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_bvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_s_axil_bvalid && !i_s_axil_bready |=> o_s_axil_bvalid && $stable(
      o_s_axil_bresp
  ));
  a_rvalid_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_s_axil_rvalid && !i_s_axil_rready |=> o_s_axil_rvalid && $stable(
      o_s_axil_rdata
  ));
  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s_axil_bvalid |-> !o_s_axil_awready);
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_s_axil_rvalid |-> !o_s_axil_arready);
  a_write_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_fire |=> o_s_axil_bvalid);
  a_read_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_fire |=> o_s_axil_rvalid);
  a_commit_no_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_r |=> $stable(staged));
  a_soft_hard_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(soft_active_r && hard_reset_r));
`endif

endmodule
