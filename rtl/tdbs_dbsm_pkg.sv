// =============================================================================
// tdbs_dbsm_pkg.sv : pass-2 mapper internal widths and types
// =============================================================================

package tdbs_dbsm_pkg;

  import tdbs_pkg::*;

  // ===========================================================================
  // Datapath widths
  // ===========================================================================
  localparam int VEL_W = 24;
  localparam int VR_W = VEL_W + 2;
  localparam int PRED_W = 27;
  localparam int ANG_W = 16;
  localparam int ATOL_W = ANG_W + 2;
  localparam int Z_W = 24;
  localparam int SIG_W = 11;
  localparam int TRIG_ADDR_W = 11;
  localparam int ASIN_W = 15;
  localparam int COS_W = 16;
  localparam int V10_W = 19;
  localparam int RECIP_W = 24;
  localparam int X_W = 25;
  localparam int XC_W = 24;
  localparam int ASIN_REG_W = 27;
  localparam int ASIN_ITERS = 22;
  localparam int ACC_W = 44;
  localparam int BANKS = 8;
  localparam int BANK_DEPTH = IMG_PIXELS / BANKS;
  localparam int BANK_ADDR_W = 7;
  localparam int PIX_W = 11;
  localparam int EXP_W = 9;
  localparam int WEIGHT_W = 9;
  localparam int BAND_ANGLE_W = 17;
  localparam int BAND_HALF_W = 16;

  // Sine offset of one alias step, round(1024 / (2 N_tx))
  localparam int OFF_TX3 = 171;
  localparam int OFF_TX2 = 256;

  // Stationary band: round(2 pi 2^13), and the largest angle tolerance used (90 deg)
  localparam int TWO_PI_Q13 = 51472;
  localparam int BAND_ATOL_MAX = 16384;

  // ===========================================================================
  // Frame constants
  // ===========================================================================
  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [LOG2N_W-1:0]      log2_nd;
    logic [NTX_W-1:0]        n_tx;
    logic [VEL_W-1:0]        vel_span;
    logic signed [V10_W-1:0] vx10;
    logic signed [V10_W-1:0] vy10;
    logic [ANG_W-1:0]        heading;
    logic [RECIP_W-1:0]      recip;
    logic                    good;
    logic                    in_range;
    logic [VEL_W-1:0]        vtol;
    logic [ATOL_W-1:0]       atol;
    logic [XC_W-1:0]         xlim;
    logic [BAND_ANGLE_W-1:0] band_angle;
    logic [BAND_HALF_W-1:0]  band_half;
  } frame_const_t;

  // ===========================================================================
  // Cell stream
  // ===========================================================================
  typedef struct packed {
    logic [BIN_W-1:0] range_bin;
    logic [DOP_W-1:0] dop;
    cell_t            word;
    logic             row_last;
    logic             frame_last;
  } map_cell_t;

  // Side data carried through the arcsine
  typedef struct packed {
    logic [BIN_W-1:0]        range_bin;
    logic [DOP_W-1:0]        dop;
    logic [LOG_W-1:0]        power;
    logic                    det;
    logic                    conf;
    logic signed [1:0]       alias_k;
    logic signed [SIG_W-1:0] sine;
    logic signed [ANG_W-1:0] coarse;
    logic signed [VR_W-1:0]  v_r;
    logic                    mover;
    logic                    x_ok;
    logic                    row_last;
    logic                    frame_last;
  } asin_side_t;

  // Mapped cell
  typedef struct packed {
    logic [BIN_W-1:0]        range_bin;
    logic [DOP_W-1:0]        dop;
    logic [LOG_W-1:0]        power;
    logic                    conf;
    logic signed [1:0]       alias_k;
    logic signed [SIG_W-1:0] sine;
    logic [ANG_W-1:0]        azimuth;
    logic signed [VR_W-1:0]  v_r;
    logic                    mover;
    logic                    unclassified;
    logic                    dbs;
    logic                    listed;
    logic                    reserved;
    logic                    row_last;
    logic                    frame_last;
  } mapped_t;

  // List entry before formatting
  typedef struct packed {
    logic                    entry;
    logic [BIN_W-1:0]        range_bin;
    logic [DOP_W-1:0]        dop;
    logic [15:0]             v_r;
    logic [ANG_W-1:0]        azimuth;
    logic [LOG_W-1:0]        power;
    logic signed [SIG_W-1:0] sine;
    logic [5:0]              flags;
  } list_item_t;

  // Splat request: two neighbouring pixels of one row
  typedef struct packed {
    logic             buffer;
    logic             hit0;
    logic [PIX_W-2:0] pixel0;
    logic [ACC_W-1:0] add0;
    logic             hit1;
    logic [PIX_W-2:0] pixel1;
    logic [ACC_W-1:0] add1;
    logic             row_last;
  } splat_t;

endpackage
