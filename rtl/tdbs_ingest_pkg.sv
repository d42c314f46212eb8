// =============================================================================
// tdbs_ingest_pkg.sv : ingest event record and helpers
// =============================================================================

package tdbs_ingest_pkg;

  import tdbs_pkg::*;

  localparam int unsigned ING_CNT_W = 10;
  localparam int unsigned ING_POS_W = 10;
  localparam int unsigned ING_SHIFT_W = 4;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [ING_CNT_W-1:0] ING_CNT_MAX = '1;

  // record items in stream order
  localparam int unsigned NUM_ITEMS = 7;
  localparam int unsigned IT_CE1 = 0;
  localparam int unsigned IT_MS1 = 1;
  localparam int unsigned IT_FE1 = 2;
  localparam int unsigned IT_MS2 = 3;
  localparam int unsigned IT_DT = 4;
  localparam int unsigned IT_CE2 = 5;
  localparam int unsigned IT_FE2 = 6;

  // A part: the frame that was acquiring. B part: the frame acquiring after.
  typedef struct packed {
    logic [NUM_ITEMS-1:0]          items;
    logic [TAG_W-1:0]              tag_a;
    logic [LOOP_W-1:0]             close_loop;
    logic [TX_W-1:0]               close_tx;
    logic                          close_zero;
    logic [NUM_RX-1:0]             close_sat;
    logic [LOOP_W-1:0]             miss_loop;
    logic [TX_W-1:0]               miss_tx;
    logic [ING_POS_W-1:0]          miss_count;
    logic                          end_drop_a;
    logic [TAG_W-1:0]              tag_b;
    logic [ING_POS_W-1:0]          lead_count;
    logic                          dc_clear;
    logic [ING_SHIFT_W-1:0]        dc_shift;
    logic [LOOP_W-1:0]             data_loop;
    logic [TX_W-1:0]               data_tx;
    logic [NS_W-1:0]               data_index;
    logic [NUM_RX-1:0][CPLX_W-1:0] data;
    logic                          last_zero;
    logic [NUM_RX-1:0]             last_sat;
    logic                          end_drop_b;
  } ing_record_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic [ING_CNT_W-1:0] count_add(input logic [ING_CNT_W-1:0] count,
                                                     input logic [ING_CNT_W-1:0] add);
    logic [ING_CNT_W:0] sum;
    sum = {1'b0, count} + {1'b0, add};
    return sum[ING_CNT_W] ? ING_CNT_MAX : sum[ING_CNT_W-1:0];
  endfunction

  // l * N_tx + t with N_tx of 1 to 3
  function automatic logic [ING_POS_W-1:0] position(
      input logic [LOOP_W-1:0] loop, input logic [TX_W-1:0] tx, input logic [NTX_W-1:0] n_tx);
    logic [ING_POS_W-1:0] result;
    result = ING_POS_W'(tx);
    if (n_tx[0]) result = result + ING_POS_W'(loop);
    if (n_tx[1]) result = result + (ING_POS_W'(loop) << 1);
    return result;
  endfunction

  function automatic logic [ING_POS_W-1:0] frame_size(input logic [NL_W-1:0] n_loops,
                                                      input logic [NTX_W-1:0] n_tx);
    logic [ING_POS_W-1:0] result;
    result = '0;
    if (n_tx[0]) result = result + ING_POS_W'(n_loops);
    if (n_tx[1]) result = result + (ING_POS_W'(n_loops) << 1);
    return result;
  endfunction

  function automatic logic cfg_in_range(input logic [NS_W-1:0] n_samples,
                                        input logic [NL_W-1:0] n_loops,
                                        input logic [NTX_W-1:0] n_tx);
    return n_samples >= NS_W'(MIN_NS) && n_samples <= NS_W'(MAX_NS)
        && n_loops >= NL_W'(MIN_NL) && n_loops <= NL_W'(MAX_NL) && n_tx != '0;
  endfunction

  function automatic acq_stat_t snapshot(
      input logic [TAG_W-1:0] tag, input logic [ING_CNT_W-1:0] missing,
      input logic [ING_CNT_W-1:0] crc, input logic [ING_CNT_W-1:0] short_long,
      input logic [ING_CNT_W-1:0] duplicate, input logic [ING_CNT_W-1:0] sat_rx,
      input logic drop_missing);
    acq_stat_t stat;
    stat.tag          = tag;
    stat.t_last       = '0;
    stat.missing      = missing;
    stat.crc          = crc;
    stat.short_long   = short_long;
    stat.duplicate    = duplicate;
    stat.sat_rx       = sat_rx;
    stat.drop_missing = drop_missing;
    return stat;
  endfunction

  function automatic logic [ING_CNT_W-1:0] popcount(input logic [NUM_RX-1:0] bits);
    logic [ING_CNT_W-1:0] result;
    result = '0;
    for (int r = 0; r < NUM_RX; r++) result = result + ING_CNT_W'(bits[r]);
    return result;
  endfunction

endpackage
