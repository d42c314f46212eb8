// =============================================================================
// tdbs_cube_pkg.sv : cube writer staging types
// =============================================================================

package tdbs_cube_pkg;

  import tdbs_pkg::*;

  localparam int unsigned SLOTS = 8;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned LANES = 8;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned SLOT_WORDS = MAX_NR / LANES;
  localparam int unsigned WORD_ADDR_W = $clog2(SLOT_WORDS);
  localparam int unsigned GROUP_SLOTS = 4;
  localparam int unsigned GROUPS = SLOTS / GROUP_SLOTS;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned PAIR_W = $clog2(MAX_PAIRS);

  typedef struct packed {
    logic              marker;
    logic [TAG_W-1:0]  tag;
    logic [PAIR_W-1:0] pair;
    logic [TX_W-1:0]   tx;
    logic              even_valid;
    logic [SLOT_W-1:0] even_slot;
    logic              odd_valid;
    logic [SLOT_W-1:0] odd_slot;
  } job_t;

  typedef struct packed {
    logic [WORD_ADDR_W-1:0] word;
    logic [LANE_W-1:0]      lane;
  } stage_pos_t;

  // Bin b of an N_r-point chirp sits in lane b / (N_r / 8) of word
  // b mod (N_r / 8). The bit-reversed bin order fills one word from eight
  // consecutive bins, so a word is written once, whole.
  function automatic stage_pos_t stage_pos(input logic [BIN_W-1:0] bin,
                                           input logic [LOG2N_W-1:0] log2_nr);
    stage_pos_t pos;
    case (log2_nr)
      LOG2N_W'(7): begin
        pos.word = WORD_ADDR_W'(bin[3:0]);
        pos.lane = bin[6:4];
      end
      LOG2N_W'(8): begin
        pos.word = WORD_ADDR_W'(bin[4:0]);
        pos.lane = bin[7:5];
      end
      default: begin
        pos.word = bin[5:0];
        pos.lane = bin[8:6];
      end
    endcase
    return pos;
  endfunction

endpackage
