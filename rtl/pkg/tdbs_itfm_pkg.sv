// =============================================================================
// tdbs_itfm_pkg.sv : itfm job type, magnitude and level code
// =============================================================================

package tdbs_itfm_pkg;
  import tdbs_pkg::*;

  localparam int unsigned NUM_BUFS = 2;
  localparam int unsigned STORE_ADDR_W = $clog2(NUM_BUFS * MAX_NS);
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned JOB_CNT_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned MAG_W = SAMPLE_W;
  localparam int unsigned CODE_W = 6;
  localparam int unsigned FACTOR_W = 8;
  localparam int unsigned GAP_W = 4;
  localparam int unsigned DILATE_W = 2;
  localparam int unsigned THRESH_W = FACTOR_W + 6 + (1 << (CODE_W - 2)) - 1;

  typedef struct packed {
    tok_e              kind;
    logic [TAG_W-1:0]  tag;
    logic [LOOP_W-1:0] loop;
    logic [TX_W-1:0]   tx;
    logic              buffer;
    logic              zero;
    logic [NUM_RX-1:0] rx_sat;
    logic              drop;
    logic [NS_W-1:0]   count;
  } job_t;

  function automatic logic [MAG_W-1:0] magnitude(input logic [CPLX_W-1:0] value);
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
    logic        [   MAG_W-1:0] abs_re;
    logic        [   MAG_W-1:0] abs_im;
    re     = value[SAMPLE_W-1:0];
    im     = value[CPLX_W-1:SAMPLE_W];
    abs_re = re < 0 ? MAG_W'(-re) : MAG_W'(re);
    abs_im = im < 0 ? MAG_W'(-im) : MAG_W'(im);
    if (abs_re > abs_im) return abs_re + (abs_im >> 1);
    return abs_im + (abs_re >> 1);
  endfunction

  // quarter-octave level: 4 times the leading-one position plus the two bits below it
  function automatic logic [CODE_W-1:0] level_code(input logic [MAG_W-1:0] mag);
    logic [MAG_W+1:0] scaled;
    level_code = '0;
    scaled     = {mag, 2'b0};
    for (int b = 1; b < MAG_W; b++) begin
      if (mag[b]) begin
        level_code = {(CODE_W - 2)'(b), scaled[b+:2]};
      end
    end
  endfunction

endpackage
