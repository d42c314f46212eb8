// =============================================================================
// tdbs_ctl_staged.sv : staged configuration registers
// =============================================================================

module tdbs_ctl_staged
  import tdbs_pkg::*;
#(
    localparam int WORD_W = AXIL_ADDR_W - 2
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // Register write
    input  logic              i_wr_ok,
    input  logic [WORD_W-1:0] i_wr_word,
    input  logic [      31:0] i_wr_data,
    output logic              o_wr_hit,
    // Register read
    input  logic [WORD_W-1:0] i_rd_word,
    output logic [      31:0] o_rd_value,
    // Staged set
    output cfg_t              o_staged
);

  // ===========================================================================
  // Register map
  // ===========================================================================

  localparam logic [WORD_W-1:0] A_FRAME_SIZE = WORD_W'('h040 >> 2);
  localparam logic [WORD_W-1:0] A_FFT_SCALE = WORD_W'('h044 >> 2);
  localparam logic [WORD_W-1:0] A_CUBE_BASE0_LO = WORD_W'('h048 >> 2);
  localparam logic [WORD_W-1:0] A_CUBE_BASE0_HI = WORD_W'('h04C >> 2);
  localparam logic [WORD_W-1:0] A_CUBE_BASE1_LO = WORD_W'('h050 >> 2);
  localparam logic [WORD_W-1:0] A_CUBE_BASE1_HI = WORD_W'('h054 >> 2);
  localparam logic [WORD_W-1:0] A_CMAP_BASE_LO = WORD_W'('h058 >> 2);
  localparam logic [WORD_W-1:0] A_CMAP_BASE_HI = WORD_W'('h05C >> 2);
  localparam logic [WORD_W-1:0] A_CHIRP_GAP = WORD_W'('h060 >> 2);
  localparam logic [WORD_W-1:0] A_MAX_MISSING = WORD_W'('h064 >> 2);
  localparam logic [WORD_W-1:0] A_DC_CTRL = WORD_W'('h068 >> 2);
  localparam logic [WORD_W-1:0] A_SAT_CTRL = WORD_W'('h06C >> 2);
  localparam logic [WORD_W-1:0] A_CFAR_CTRL = WORD_W'('h070 >> 2);
  localparam logic [WORD_W-1:0] A_CFAR_ALPHA = WORD_W'('h074 >> 2);
  localparam logic [WORD_W-1:0] A_ALIAS_MARGIN = WORD_W'('h078 >> 2);
  localparam logic [WORD_W-1:0] A_MOUNT_POS = WORD_W'('h080 >> 2);
  localparam logic [WORD_W-1:0] A_MOUNT_YAW = WORD_W'('h084 >> 2);
  localparam logic [WORD_W-1:0] A_CAN_MAX_AGE = WORD_W'('h088 >> 2);
  localparam logic [WORD_W-1:0] A_EGO_GATE = WORD_W'('h08C >> 2);
  localparam logic [WORD_W-1:0] A_DBS_TOL = WORD_W'('h090 >> 2);
  localparam logic [WORD_W-1:0] A_DBS_XTOL = WORD_W'('h094 >> 2);
  localparam logic [WORD_W-1:0] A_GRID_DECAY = WORD_W'('h098 >> 2);
  localparam logic [WORD_W-1:0] A_WDOG_PASS1 = WORD_W'('h09C >> 2);
  localparam logic [WORD_W-1:0] A_VEL_SPAN = WORD_W'('h0A0 >> 2);
  localparam logic [WORD_W-1:0] A_RANGE_BIN = WORD_W'('h0A4 >> 2);
  localparam logic [WORD_W-1:0] A_ITFM_CTRL = WORD_W'('h0A8 >> 2);
  localparam logic [WORD_W-1:0] A_WDOG_ACQ = WORD_W'('h0AC >> 2);
  localparam logic [WORD_W-1:0] A_WDOG_EGO = WORD_W'('h0B0 >> 2);
  localparam logic [WORD_W-1:0] A_WDOG_PASS2 = WORD_W'('h0B4 >> 2);

  // ===========================================================================
  // Write decode
  // ===========================================================================
  cfg_t              staged_r;
  cfg_t              staged_nxt;
  logic              wr_reg;
  logic [WORD_W-1:0] wr_word;
  logic [      31:0] wd;

  assign wr_word = i_wr_word;
  assign wr_reg = i_wr_word[13:10] == 4'h0;
  assign wd = i_wr_data;

  assign o_wr_hit = wr_reg && (wr_word >= A_FRAME_SIZE) && (wr_word <= A_WDOG_PASS2) &&
      (wr_word != WORD_W'('h07C >> 2));

  always_comb begin
    staged_nxt = staged_r;
    if (i_wr_ok && wr_reg) begin
      unique case (wr_word)
        A_FRAME_SIZE: begin
          staged_nxt.n_samples = wd[9:0];
          staged_nxt.n_loops   = wd[24:16];
          staged_nxt.n_tx      = wd[29:28];
        end
        A_FFT_SCALE: begin
          staged_nxt.rfft_scale = wd[8:0];
          staged_nxt.dfft_scale = wd[23:16];
        end
        A_CUBE_BASE0_LO: staged_nxt.cube_base0[31:0] = wd;
        A_CUBE_BASE0_HI: staged_nxt.cube_base0[39:32] = wd[7:0];
        A_CUBE_BASE1_LO: staged_nxt.cube_base1[31:0] = wd;
        A_CUBE_BASE1_HI: staged_nxt.cube_base1[39:32] = wd[7:0];
        A_CMAP_BASE_LO:  staged_nxt.cmap_base[31:0] = wd;
        A_CMAP_BASE_HI:  staged_nxt.cmap_base[39:32] = wd[7:0];
        A_CHIRP_GAP:     staged_nxt.chirp_gap = wd[23:0];
        A_MAX_MISSING:   staged_nxt.max_missing = wd[9:0];
        A_DC_CTRL:       staged_nxt.dc_shift = wd[3:0];
        A_SAT_CTRL: begin
          staged_nxt.sat_thresh = wd[9:0];
          staged_nxt.sat_weight = wd[31:16];
        end
        A_CFAR_CTRL: begin
          staged_nxt.cfar_rank  = wd[4:0];
          staged_nxt.cfar_guard = wd[9:8];
        end
        A_CFAR_ALPHA: begin
          staged_nxt.cfar_os_alpha = wd[15:0];
          staged_nxt.cfar_ca_alpha = wd[31:16];
        end
        A_ALIAS_MARGIN:  staged_nxt.alias_margin = wd[15:0];
        A_MOUNT_POS: begin
          staged_nxt.mount_x = wd[15:0];
          staged_nxt.mount_y = wd[31:16];
        end
        A_MOUNT_YAW:     staged_nxt.mount_yaw = wd[15:0];
        A_CAN_MAX_AGE:   staged_nxt.can_max_age = wd;
        A_EGO_GATE:      staged_nxt.ego_gate = wd[15:0];
        A_DBS_TOL: begin
          staged_nxt.dbs_vtol = wd[15:0];
          staged_nxt.dbs_atol = wd[31:16];
        end
        A_DBS_XTOL:      staged_nxt.dbs_xtol = wd[15:0];
        A_GRID_DECAY:    staged_nxt.grid_decay = wd[15:0];
        A_WDOG_PASS1:    staged_nxt.wdog_pass1 = wd[23:0];
        A_VEL_SPAN:      staged_nxt.vel_span = wd[23:0];
        A_RANGE_BIN:     staged_nxt.range_bin = wd[15:0];
        A_ITFM_CTRL: begin
          staged_nxt.itfm_enable = wd[0];
          staged_nxt.itfm_dilate = wd[5:4];
          staged_nxt.itfm_factor = wd[15:8];
          staged_nxt.itfm_whole  = wd[19:16];
        end
        A_WDOG_ACQ:      staged_nxt.wdog_acq = wd[23:0];
        A_WDOG_EGO:      staged_nxt.wdog_ego = wd[23:0];
        A_WDOG_PASS2:    staged_nxt.wdog_pass2 = wd[23:0];
        default:         ;
      endcase
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      staged_r.n_samples     <= 10'd512;
      staged_r.n_loops       <= 9'd256;
      staged_r.n_tx          <= 2'd3;
      staged_r.rfft_scale    <= '0;
      staged_r.dfft_scale    <= '0;
      staged_r.cube_base0    <= '0;
      staged_r.cube_base1    <= '0;
      staged_r.cmap_base     <= '0;
      staged_r.chirp_gap     <= 24'h01_0000;
      staged_r.max_missing   <= 10'h010;
      staged_r.dc_shift      <= '0;
      staged_r.sat_thresh    <= 10'h010;
      staged_r.sat_weight    <= '0;
      staged_r.cfar_rank     <= 5'h12;
      staged_r.cfar_guard    <= 2'd1;
      staged_r.cfar_os_alpha <= 16'h0300;
      staged_r.cfar_ca_alpha <= 16'h0300;
      staged_r.alias_margin  <= 16'h0080;
      staged_r.mount_x       <= '0;
      staged_r.mount_y       <= '0;
      staged_r.mount_yaw     <= '0;
      staged_r.can_max_age   <= 32'h05F5_E100;
      staged_r.ego_gate      <= 16'h0080;
      staged_r.dbs_vtol      <= 16'h0080;
      staged_r.dbs_atol      <= 16'h0100;
      staged_r.dbs_xtol      <= 16'h0148;
      staged_r.grid_decay    <= 16'h0040;
      staged_r.wdog_pass1    <= 24'h40_0000;
      staged_r.vel_span      <= 24'h20_7230;
      staged_r.range_bin     <= 16'h199A;
      staged_r.itfm_enable   <= 1'b1;
      staged_r.itfm_dilate   <= 2'd2;
      staged_r.itfm_factor   <= 8'h70;
      staged_r.itfm_whole    <= 4'd11;
      staged_r.wdog_acq      <= 24'h01_0000;
      staged_r.wdog_ego      <= 24'h04_0000;
      staged_r.wdog_pass2    <= 24'h20_0000;
    end else begin
      staged_r <= staged_nxt;
    end
  end

  // ===========================================================================
  // Read mux
  // ===========================================================================
  always_comb begin
    o_rd_value = '0;
    unique case (i_rd_word)
      A_FRAME_SIZE: begin
        o_rd_value[9:0]   = staged_r.n_samples;
        o_rd_value[24:16] = staged_r.n_loops;
        o_rd_value[29:28] = staged_r.n_tx;
      end
      A_FFT_SCALE: begin
        o_rd_value[8:0]   = staged_r.rfft_scale;
        o_rd_value[23:16] = staged_r.dfft_scale;
      end
      A_CUBE_BASE0_LO: o_rd_value = staged_r.cube_base0[31:0];
      A_CUBE_BASE0_HI: o_rd_value = {24'd0, staged_r.cube_base0[39:32]};
      A_CUBE_BASE1_LO: o_rd_value = staged_r.cube_base1[31:0];
      A_CUBE_BASE1_HI: o_rd_value = {24'd0, staged_r.cube_base1[39:32]};
      A_CMAP_BASE_LO: o_rd_value = staged_r.cmap_base[31:0];
      A_CMAP_BASE_HI: o_rd_value = {24'd0, staged_r.cmap_base[39:32]};
      A_CHIRP_GAP: o_rd_value = {8'd0, staged_r.chirp_gap};
      A_MAX_MISSING: o_rd_value = {22'd0, staged_r.max_missing};
      A_DC_CTRL: o_rd_value = {28'd0, staged_r.dc_shift};
      A_SAT_CTRL: o_rd_value = {staged_r.sat_weight, 6'd0, staged_r.sat_thresh};
      A_CFAR_CTRL: o_rd_value = {22'd0, staged_r.cfar_guard, 3'd0, staged_r.cfar_rank};
      A_CFAR_ALPHA: o_rd_value = {staged_r.cfar_ca_alpha, staged_r.cfar_os_alpha};
      A_ALIAS_MARGIN: o_rd_value = {16'd0, staged_r.alias_margin};
      A_MOUNT_POS: o_rd_value = {staged_r.mount_y, staged_r.mount_x};
      A_MOUNT_YAW: o_rd_value = {16'd0, staged_r.mount_yaw};
      A_CAN_MAX_AGE: o_rd_value = staged_r.can_max_age;
      A_EGO_GATE: o_rd_value = {16'd0, staged_r.ego_gate};
      A_DBS_TOL: o_rd_value = {staged_r.dbs_atol, staged_r.dbs_vtol};
      A_DBS_XTOL: o_rd_value = {16'd0, staged_r.dbs_xtol};
      A_GRID_DECAY: o_rd_value = {16'd0, staged_r.grid_decay};
      A_WDOG_PASS1: o_rd_value = {8'd0, staged_r.wdog_pass1};
      A_VEL_SPAN: o_rd_value = {8'd0, staged_r.vel_span};
      A_RANGE_BIN: o_rd_value = {16'd0, staged_r.range_bin};
      A_ITFM_CTRL:
      o_rd_value = {
        12'd0,
        staged_r.itfm_whole,
        staged_r.itfm_factor,
        2'd0,
        staged_r.itfm_dilate,
        3'd0,
        staged_r.itfm_enable
      };
      A_WDOG_ACQ: o_rd_value = {8'd0, staged_r.wdog_acq};
      A_WDOG_EGO: o_rd_value = {8'd0, staged_r.wdog_ego};
      A_WDOG_PASS2: o_rd_value = {8'd0, staged_r.wdog_pass2};
      default: o_rd_value = '0;
    endcase
  end

  assign o_staged = staged_r;

endmodule
