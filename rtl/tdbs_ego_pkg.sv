// =============================================================================
// tdbs_ego_pkg.sv : ego radar-fit widths, constants and types
// =============================================================================

package tdbs_ego_pkg;

  // ===========================================================================
  // Widths
  // ===========================================================================
  localparam int VEL_W = 24;
  localparam int V10_W = 19;
  localparam int COS_W = 15;
  localparam int SIG_W = 11;
  localparam int W_W = 16;
  localparam int U_W = 16;
  localparam int CNT_W = 11;
  localparam int HYP_IDX_W = 6;
  localparam int TAU_W = 11;
  localparam int FWD_W = VEL_W + 9;

  // Refit sums, wide enough for 1,024 entries
  localparam int SCC_W = 41;
  localparam int SSS_W = 31;
  localparam int SCS_W = 37;
  localparam int SWC_W = 42;
  localparam int SWS_W = 37;

  // ===========================================================================
  // Fit constants
  // ===========================================================================
  localparam int HYPOTHESES = 64;
  localparam int SINE_LIM = 896;
  localparam int DET_MIN = 1 << 22;
  localparam int TOL = 96;
  localparam int TOL_SHIFT = 6;
  localparam int MIN_INLIERS = 16;
  localparam int NARROW = 1;
  localparam int JUMP_GATE = 131_072;
  localparam int ACC_STEP = 825;
  localparam int AGE_SHIFT = 20;
  localparam int AGE_UNITS_W = 16;
  localparam int LIMIT_W = 26;
  localparam int MOUNT_X_MIN = 256;
  localparam int YAW_MAX = 128;
  localparam logic [31:0] LFSR_TAPS = 32'h8020_0003;

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef struct packed {
    logic [COS_W-1:0]        c;
    logic signed [SIG_W-1:0] s;
    logic signed [W_W-1:0]   w;
  } fit_entry_t;

  typedef struct packed {
    logic [CNT_W-1:0]        count;
    logic [SCC_W-1:0]        cc;
    logic [SSS_W-1:0]        ss;
    logic signed [SCS_W-1:0] cs;
    logic signed [SWC_W-1:0] wc;
    logic signed [SWS_W-1:0] ws;
  } fit_sums_t;

  // ===========================================================================
  // Functions
  // ===========================================================================
  // rnd_8 of a Q8.16 velocity, clamped to a symmetric 16-bit range
  function automatic logic signed [U_W-1:0] round_to_q8(input logic signed [VEL_W-1:0] value);
    localparam int ROUNDED_W = VEL_W - 7;
    localparam logic signed [U_W-1:0] LIMIT = U_W'((1 << (U_W - 1)) - 1);
    logic signed [ROUNDED_W-1:0] rounded;
    rounded = ROUNDED_W'((VEL_W + 1)'(value) + (VEL_W + 1)'(128) >>> 8);
    if (rounded > ROUNDED_W'(LIMIT)) begin
      return LIMIT;
    end
    if (rounded < -ROUNDED_W'(LIMIT)) begin
      return -LIMIT;
    end
    return U_W'(rounded);
  endfunction

endpackage
