// =============================================================================
// tdbs_pkg.sv : shared parameters and types
// =============================================================================

package tdbs_pkg;

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int NUM_RX = 4;
  localparam int MAX_TX = 3;
  localparam int MAX_CH = NUM_RX * MAX_TX;
  localparam int MIN_NS = 128;
  localparam int MAX_NS = 512;
  localparam int MAX_NR = 512;
  localparam int MIN_NL = 32;
  localparam int MAX_NL = 256;
  localparam int MAX_ND = 256;
  localparam int MAX_COLS = MAX_NR / 8;
  localparam int MAX_PAIRS = MAX_NL / 2;
  localparam int NUM_BEAMS = 32;
  localparam int IMG_PIXELS = 600;
  localparam int GRID_SIZE = 256;
  localparam int MAX_DET = 1024;

  localparam int SAMPLE_W = 16;
  localparam int CPLX_W = 2 * SAMPLE_W;
  localparam int LOG_W = 16;
  localparam int SINE_W = 12;

  localparam int NS_W = 10;
  localparam int NL_W = 9;
  localparam int NTX_W = 2;
  localparam int LOOP_W = 8;
  localparam int TX_W = 2;
  localparam int RX_W = 2;
  localparam int CH_W = 4;
  localparam int BIN_W = 9;
  localparam int DOP_W = 8;
  localparam int COL_W = 6;
  localparam int LOG2N_W = 4;
  localparam int RFFT_STAGES = 9;
  localparam int DFFT_STAGES = 8;

  // ===========================================================================
  // Frame context
  // ===========================================================================
  localparam int NUM_CTX = 4;
  localparam int TAG_W = 2;
  localparam int SEQ_W = 32;
  localparam int TIME_W = 64;

  // ===========================================================================
  // Bus widths
  // ===========================================================================
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 5;
  localparam int AXI_LEN_W = 8;
  localparam int BURST_BEATS = 16;
  localparam int BEAT_LEN_W = 4;
  localparam int MAX_OUTSTANDING = 16;
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int TUSER_W = 12;

  // tuser fields
  localparam int TUSER_START = 0;
  localparam int TUSER_TX_LSB = 1;
  localparam int TUSER_LOOP_LSB = 3;
  localparam int TUSER_CRC = 11;

  // AXI responses
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Read IDs: 0..15 are cube reorder-buffer slots
  localparam logic [AXI_ID_W-1:0] RID_CMAP = 5'd16;
  localparam logic [AXI_ID_W-1:0] RID_DESC = 5'd17;

  // Write IDs, also the dma's write client indices
  localparam int WID_CUBE = 0;
  localparam int WID_CMAP = 1;
  localparam int WID_IMAGE = 2;
  localparam int WID_GRID = 3;
  localparam int WID_LIST = 4;
  localparam int WID_RECORD = 5;

  // ===========================================================================
  // Output buffers
  // ===========================================================================
  localparam int IMG_ROW_PITCH = 1280;
  localparam int IMG_ROW_BEATS = IMG_ROW_PITCH / 16;
  localparam int GRID_ROW_PITCH = 512;
  localparam int GRID_ROW_BEATS = GRID_ROW_PITCH / 16;
  localparam int LIST_ENTRY_BYTES = 16;
  localparam int DESC_BYTES = 128;
  localparam int DESC_BEATS = DESC_BYTES / 16;
  localparam int RING_IDX_W = 8;
  localparam int LIST_CAP_W = 16;

  // ===========================================================================
  // Drop reasons and quality word
  // ===========================================================================
  typedef enum logic [3:0] {
    DROP_NONE           = 4'd0,
    DROP_BAD_CONFIG     = 4'd1,
    DROP_INPUT_OVERFLOW = 4'd2,
    DROP_BUSY           = 4'd3,
    DROP_NO_DESCRIPTOR  = 4'd4,
    DROP_MISSING        = 4'd5,
    DROP_AXI_ERROR      = 4'd6,
    DROP_DESC_ERROR     = 4'd7,
    DROP_WATCHDOG       = 4'd8
  } drop_reason_e;

  typedef enum logic [1:0] {
    STAGE_ACQ   = 2'd0,
    STAGE_PASS1 = 2'd1,
    STAGE_EGO   = 2'd2,
    STAGE_PASS2 = 2'd3
  } stage_e;

  localparam int Q_CRC = 0;
  localparam int Q_SHORT_LONG = 1;
  localparam int Q_MISSING = 2;
  localparam int Q_DUPLICATE = 3;
  localparam int Q_SATURATION = 4;
  localparam int Q_INTERFERENCE = 5;
  localparam int Q_RFFT_SAT = 6;
  localparam int Q_DFFT_SAT = 7;
  localparam int Q_DET_CAPPED = 8;
  localparam int Q_LIST_CAPPED = 9;
  localparam int Q_EGO_NOT_GOOD = 10;
  localparam int Q_SPEED_RANGE = 11;
  localparam int Q_CAN_STALE = 12;
  localparam int Q_GRID_RESTART = 13;
  localparam int Q_POSE_CAN = 14;
  localparam int Q_POSE_KEPT = 15;
  localparam int QUALITY_W = 16;

  // ===========================================================================
  // Configuration snapshot (staged set)
  // ===========================================================================
  typedef struct packed {
    logic [NS_W-1:0]        n_samples;
    logic [NL_W-1:0]        n_loops;
    logic [NTX_W-1:0]       n_tx;
    logic [RFFT_STAGES-1:0] rfft_scale;
    logic [DFFT_STAGES-1:0] dfft_scale;
    logic [AXI_ADDR_W-1:0]  cube_base0;
    logic [AXI_ADDR_W-1:0]  cube_base1;
    logic [AXI_ADDR_W-1:0]  cmap_base;
    logic [23:0]            chirp_gap;
    logic [9:0]             max_missing;
    logic [3:0]             dc_shift;
    logic [9:0]             sat_thresh;
    logic [15:0]            sat_weight;
    logic [4:0]             cfar_rank;
    logic [1:0]             cfar_guard;
    logic [LOG_W-1:0]       cfar_os_alpha;
    logic [LOG_W-1:0]       cfar_ca_alpha;
    logic [LOG_W-1:0]       alias_margin;
    logic signed [15:0]     mount_x;
    logic signed [15:0]     mount_y;
    logic [15:0]            mount_yaw;
    logic [31:0]            can_max_age;
    logic [15:0]            ego_gate;
    logic [15:0]            dbs_vtol;
    logic [15:0]            dbs_atol;
    logic [15:0]            dbs_xtol;
    logic [LOG_W-1:0]       grid_decay;
    logic [23:0]            wdog_pass1;
    logic [23:0]            vel_span;
    logic [15:0]            range_bin;
    logic                   itfm_enable;
    logic [1:0]             itfm_dilate;
    logic [7:0]             itfm_factor;
    logic [3:0]             itfm_whole;
    logic [23:0]            wdog_acq;
    logic [23:0]            wdog_ego;
    logic [23:0]            wdog_pass2;
  } cfg_t;

  // Context entry, looked up by frame tag
  typedef struct packed {
    logic               valid;
    cfg_t               cfg;
    logic [LOG2N_W-1:0] log2_nr;
    logic [LOG2N_W-1:0] log2_nd;
    logic               cube_buf;
    logic               rwin_bank;
    logic               dwin_bank;
    logic               cal_bank;
    logic [SEQ_W-1:0]   seq;
    logic [TIME_W-1:0]  t_start;
  } ctx_t;

  // ===========================================================================
  // Tables
  // ===========================================================================
  typedef enum logic [1:0] {
    TBL_RWIN = 2'd0,
    TBL_DWIN = 2'd1,
    TBL_CAL  = 2'd2
  } tbl_sel_e;

  typedef struct packed {
    tbl_sel_e    sel;
    logic        bank;
    logic [8:0]  index;
    logic [31:0] data;
  } tbl_wr_t;

  // ===========================================================================
  // Stream tokens
  // ===========================================================================
  typedef enum logic [1:0] {
    TOK_DATA      = 2'd0,
    TOK_CHIRP_END = 2'd1,
    TOK_MISSING   = 2'd2,
    TOK_FRAME_END = 2'd3
  } tok_e;

  // ingest -> itfm, one beat of four RX samples or a token
  typedef struct packed {
    tok_e                          kind;
    logic [TAG_W-1:0]              tag;
    logic [LOOP_W-1:0]             loop;
    logic [TX_W-1:0]               tx;
    logic [NS_W-1:0]               index;
    logic [NUM_RX-1:0][CPLX_W-1:0] data;
    logic                          zero;
    logic [NUM_RX-1:0]             rx_sat;
    logic                          drop;
  } ing_beat_t;

  // itfm -> rfft, one sample of one RX or a token
  typedef struct packed {
    tok_e                      kind;
    logic [TAG_W-1:0]          tag;
    logic [LOOP_W-1:0]         loop;
    logic [TX_W-1:0]           tx;
    logic [RX_W-1:0]           rx;
    logic [NS_W-1:0]           index;
    logic                      last;
    logic [CPLX_W-1:0] sample;
    logic                      drop;
  } smp_t;

  // rfft -> cube writer, one range bin of one RX or a token
  typedef struct packed {
    tok_e                      kind;
    logic [TAG_W-1:0]          tag;
    logic [LOOP_W-1:0]         loop;
    logic [TX_W-1:0]           tx;
    logic [RX_W-1:0]           rx;
    logic [BIN_W-1:0]          bin;
    logic                      last;
    logic [CPLX_W-1:0] sample;
    logic                      drop;
  } rbin_t;

  // cube reader -> dfft, two lanes in (loop, range, channel) order
  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [COL_W-1:0]       col;
    logic [LOOP_W-1:0]      loop;
    logic [1:0]             rsub;
    logic [CH_W-1:0]        ch;
    logic                   first;
    logic                   last;
    logic [1:0][CPLX_W-1:0] lane;
  } col_smp_t;

  // dfft -> cfar and dbf, two lanes in (bit-reversed Doppler, range, channel) order
  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [COL_W-1:0]       col;
    logic [DOP_W-1:0]       dop;
    logic [1:0]             rsub;
    logic [CH_W-1:0]        ch;
    logic                   first;
    logic                   last;
    logic [1:0][CPLX_W-1:0] lane;
  } dop_smp_t;

  // cfar -> dbf, one decision a cell
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [BIN_W-1:0] range_bin;
    logic [DOP_W-1:0] dop;
    logic [LOG_W-1:0] power;
    logic             det;
    logic             last;
  } cfar_dec_t;

  // Cell word
  typedef struct packed {
    logic                     det;
    logic                     alias_conf;
    logic signed [1:0]        alias_idx;
    logic signed [SINE_W-1:0] sine;
    logic [LOG_W-1:0]         power;
  } cell_t;

  // dbf -> ego
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [BIN_W-1:0] range_bin;
    logic [DOP_W-1:0] dop;
    cell_t            word;
    logic             last;
  } det_t;

  // source of the velocity that moves the grid pose
  typedef enum logic [1:0] {
    POSE_RESULT = 2'd0,
    POSE_CAN    = 2'd1,
    POSE_KEPT   = 2'd2,
    POSE_NONE   = 2'd3
  } pose_src_e;

  // ego result, sensor frame
  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic signed [23:0] vx;
    logic signed [23:0] vy;
    logic [23:0]        speed;
    logic [15:0]        heading;
    logic signed [23:0] yaw;
    logic [15:0]        health;
    logic               good;
    logic               in_range;
    pose_src_e          pose_src;
    logic [23:0]        pose_speed;
    logic [15:0]        pose_heading;
    logic signed [23:0] pose_yaw;
  } ego_t;

  // dbsm -> grid, one mapped cell
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [BIN_W-1:0] range_bin;
    logic [15:0]      azimuth;
    logic [LOG_W-1:0] power;
    logic             last;
  } polar_t;

  // Output beats into the dma writers
  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [BIN_W-1:0]      row;
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } img_beat_t;

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [7:0]            row;
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } grid_beat_t;

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic                  entry;
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } list_beat_t;

  // ===========================================================================
  // DMA client channels
  // ===========================================================================
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [BEAT_LEN_W-1:0] len;
  } dma_aw_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } dma_w_t;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [BEAT_LEN_W-1:0] len;
    logic [3:0]            slot;
  } dma_ar_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [3:0]            slot;
    logic                  last;
    logic                  err;
  } dma_r_t;

  // ===========================================================================
  // Frame reports into ctl
  // ===========================================================================
  typedef struct packed {
    logic [TAG_W-1:0]  tag;
    logic [TIME_W-1:0] t_last;
    logic [9:0]        missing;
    logic [9:0]        crc;
    logic [9:0]        short_long;
    logic [9:0]        duplicate;
    logic [9:0]        sat_rx;
    logic              drop_missing;
  } acq_stat_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [10:0]      det_count;
    logic [15:0]      det_over;
  } p1_stat_t;

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [LIST_CAP_W-1:0] list_count;
    logic [15:0]           list_over;
    logic [15:0]           dbs_cells;
  } p2_stat_t;

  // Descriptor claim and record write
  typedef enum logic [1:0] {
    CLAIM_OK       = 2'd0,
    CLAIM_DESC_ERR = 2'd1,
    CLAIM_RING_ERR = 2'd2
  } claim_status_e;

  typedef struct packed {
    logic [SEQ_W-1:0]      seq;
    logic                  dropped;
    drop_reason_e          reason;
    logic [1:0]            stage;
    logic [QUALITY_W-1:0]  quality;
    logic                  start_kept;
    logic [TIME_W-1:0]     t_start;
    logic [TIME_W-1:0]     t_last;
    logic [LIST_CAP_W-1:0] list_count;
    logic [10:0]           det_count;
    logic [23:0]           ego_speed;
    logic [15:0]           ego_heading;
    logic [15:0]           ego_health;
    logic [9:0]            missing;
    logic [9:0]            crc;
    logic [9:0]            short_long;
    logic [9:0]            duplicate;
    logic [9:0]            sat_rx;
    logic [15:0]           rfft_sat;
    logic [15:0]           dfft_sat;
    logic [15:0]           itfm_bursts;
  } record_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic [BIN_W-1:0] bit_reverse(input logic [BIN_W-1:0] value,
                                                   input logic [LOG2N_W-1:0] bits);
    logic [BIN_W-1:0] result;
    result = '0;
    for (int i = 0; i < BIN_W; i++) begin
      if (i < int'(bits)) result[int'(bits)-1-i] = value[i];
    end
    return result;
  endfunction

endpackage
