// =============================================================================
// tdbs_dbf_pkg.sv : beamformer internal widths and types
// =============================================================================

package tdbs_dbf_pkg;

  import tdbs_pkg::*;

  // ===========================================================================
  // Datapath widths
  // ===========================================================================
  localparam int LANES = 2;
  localparam int ROTS = 8;
  localparam int ROT_W = 17;
  localparam int ACC_W = 19;
  localparam int SUM_W = 20;
  localparam int BEAM_W = 21;
  localparam int POW_W = 41;
  localparam int LEAD_W = 6;
  localparam int E_W = 11;
  localparam int HYPS = 3;
  localparam int GROUP_BINS = 8;
  localparam int BEAM_BIN_W = 5;
  localparam int SLOTS = 3;
  localparam int SLOT_W = 2;

  // s3 = round(32768 * sqrt(3) / 2)
  localparam int S3_CONST = 28378;

  // ===========================================================================
  // Side information
  // ===========================================================================
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [1:0]       rsub;
    logic [DOP_W-1:0] dop;
    logic             col_last;
    logic [NTX_W-1:0] n_tx;
  } cell_info_t;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    cell_info_t      cell_info;
  } smp_info_t;

  // Peak of one hypothesis with the log powers around it
  typedef struct packed {
    logic [POW_W-1:0]      power;
    logic [BEAM_BIN_W-1:0] bin;
    logic [LOG_W-1:0]      below;
    logic [LOG_W-1:0]      center;
    logic [LOG_W-1:0]      above;
  } hyp_peak_t;

  // Beamformer part of a cell word
  typedef struct packed {
    logic                     conf;
    logic signed [1:0]        alias_idx;
    logic signed [SINE_W-1:0] sine;
  } beam_res_t;

  typedef enum logic [1:0] {
    COMB_SUM   = 2'd0,
    COMB_DIFF  = 2'd1,
    COMB_PLUS  = 2'd2,
    COMB_MINUS = 2'd3
  } comb_e;

endpackage
