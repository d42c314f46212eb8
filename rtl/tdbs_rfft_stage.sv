// =============================================================================
// tdbs_rfft_stage.sv : one range SDF butterfly with its rotator
// =============================================================================

// The delay line drains on its own: in the first half of a block the stage
// emits the stored differences of the previous block whether or not input
// arrives, so a bubble at the input never holds the last block inside.
module tdbs_rfft_stage #(
    parameter int unsigned STAGE  = 0,
    parameter int unsigned DATA_W = 18,
    parameter int unsigned SAT_W  = 6
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_tick,
    input  logic                     i_clear,
    input  logic                     i_bypass,
    input  logic                     i_scale,
    input  logic        [       1:0] i_rotate,
    input  logic                     i_valid,
    input  logic signed [DATA_W-1:0] i_re,
    input  logic signed [DATA_W-1:0] i_im,
    input  logic        [ SAT_W-1:0] i_sat,
    output logic                     o_valid,
    output logic signed [DATA_W-1:0] o_re,
    output logic signed [DATA_W-1:0] o_im,
    output logic        [ SAT_W-1:0] o_sat
);

  // ===========================================================================
  // Geometry
  // ===========================================================================
  localparam int unsigned LAST_STAGE = 8;
  localparam int unsigned DELAY = 1 << (LAST_STAGE - STAGE);
  localparam int unsigned POS_W = $clog2(2 * DELAY);
  localparam int unsigned DRAIN_W = $clog2(DELAY + 1);
  localparam int unsigned ADDR_W = (DELAY > 1) ? $clog2(DELAY) : 1;
  localparam int unsigned ITEM_W = SAT_W + 2 * DATA_W;
  localparam bit USE_RAM = DELAY >= 128;
  localparam bit HAS_TWIDDLE = STAGE % 2 == 0 && STAGE < LAST_STAGE;
  localparam int unsigned ROT_W = $clog2(4 * DELAY);
  localparam int unsigned COEF_W = 16;
  localparam int unsigned PROD_W = DATA_W + COEF_W;
  localparam int unsigned PAIR_SHIFT = (STAGE >= 1) ? STAGE - 1 : 0;
  localparam int unsigned ROM_INDEX_W = 9;
  localparam int unsigned SHIFT_W = ROM_INDEX_W + 1;

  localparam logic [1:0] ROT_MINUS_J = 2'd1;
  localparam logic [1:0] ROT_TWIDDLE = 2'd2;
  localparam logic [1:0] ROT_LONE = 2'd3;

  localparam logic [POS_W-1:0] HALF = POS_W'(DELAY);
  localparam logic [POS_W-1:0] LAST_POS = POS_W'(2 * DELAY - 1);
  localparam logic [DRAIN_W-1:0] DRAIN_DONE = DRAIN_W'(DELAY);
  localparam logic [SAT_W-1:0] SAT_MAX = '1;
  localparam logic signed [DATA_W-1:0] DATA_MAX = {1'b0, {(DATA_W - 1) {1'b1}}};
  localparam logic signed [DATA_W-1:0] DATA_MIN = {1'b1, {(DATA_W - 1) {1'b0}}};

  // ===========================================================================
  // Arithmetic helpers
  // ===========================================================================
  function automatic logic [SAT_W-1:0] sat_add(input logic [SAT_W-1:0] count,
                                               input logic [1:0] events);
    logic [SAT_W:0] sum;
    sum = {1'b0, count} + (SAT_W + 1)'(events);
    return sum[SAT_W] ? SAT_MAX : sum[SAT_W-1:0];
  endfunction

  // sat_18 of a wider value; hit says whether it changed the value
  function automatic logic signed [DATA_W-1:0] clamp(input logic signed [DATA_W+2:0] value,
                                                     output logic hit);
    hit = 1'b1;
    if (value > (DATA_W + 3)'(DATA_MAX)) return DATA_MAX;
    if (value < (DATA_W + 3)'(DATA_MIN)) return DATA_MIN;
    hit = 1'b0;
    return value[DATA_W-1:0];
  endfunction

  // optional halving, then sat_18
  function automatic logic signed [DATA_W-1:0] scale_clamp(input logic signed [DATA_W:0] value,
                                                           input logic halve, output logic hit);
    logic signed [DATA_W+2:0] wide;
    wide = (DATA_W + 3)'(value);
    if (halve) begin
      wide = (wide + 1) >>> 1;
    end
    return clamp(wide, hit);
  endfunction

  // ===========================================================================
  // Position state
  // ===========================================================================
  logic [  POS_W-1:0] pos_r;
  logic [  POS_W-1:0] pos_nxt;
  logic [DRAIN_W-1:0] drain_r;
  logic [DRAIN_W-1:0] drain_nxt;

  logic               second_half;
  logic               draining;
  logic [ ADDR_W-1:0] slot;
  logic [ ADDR_W-1:0] read_addr;
  logic [ ADDR_W-1:0] read_addr_nxt;
  logic [ ITEM_W-1:0] stored;

  logic               mem_write;
  logic [ ADDR_W-1:0] mem_waddr;
  logic [ ITEM_W-1:0] mem_wdata;

  assign second_half = pos_r >= HALF;
  assign draining    = drain_r != DRAIN_DONE;
  assign slot        = ADDR_W'(pos_r & POS_W'(DELAY - 1));
  assign read_addr   = second_half ? slot : ADDR_W'(drain_r & DRAIN_W'(DELAY - 1));

  // ===========================================================================
  // Butterfly
  // ===========================================================================
  logic signed [DATA_W-1:0] u_re;
  logic signed [DATA_W-1:0] u_im;
  logic        [ SAT_W-1:0] u_sat;
  logic signed [  DATA_W:0] sum_re;
  logic signed [  DATA_W:0] sum_im;
  logic signed [  DATA_W:0] dif_re;
  logic signed [  DATA_W:0] dif_im;
  logic signed [DATA_W-1:0] top_re;
  logic signed [DATA_W-1:0] top_im;
  logic signed [DATA_W-1:0] bot_re;
  logic signed [DATA_W-1:0] bot_im;
  logic                     hit_top_re;
  logic                     hit_top_im;
  logic                     hit_bot_re;
  logic                     hit_bot_im;

  logic                     bf_valid;
  logic signed [DATA_W-1:0] bf_re;
  logic signed [DATA_W-1:0] bf_im;
  logic        [ SAT_W-1:0] bf_sat;

  always_comb begin
    {u_sat, u_im, u_re} = stored;
    sum_re = u_re + i_re;
    sum_im = u_im + i_im;
    dif_re = u_re - i_re;
    dif_im = u_im - i_im;
    top_re = scale_clamp(sum_re, i_scale, hit_top_re);
    top_im = scale_clamp(sum_im, i_scale, hit_top_im);
    bot_re = scale_clamp(dif_re, i_scale, hit_bot_re);
    bot_im = scale_clamp(dif_im, i_scale, hit_bot_im);
  end

  // ===========================================================================
  // Delay line control
  // ===========================================================================
  always_comb begin
    pos_nxt   = pos_r;
    drain_nxt = drain_r;
    mem_write = 1'b0;
    mem_waddr = slot;
    mem_wdata = {i_sat, i_im, i_re};
    bf_valid  = 1'b0;
    bf_re     = i_re;
    bf_im     = i_im;
    bf_sat    = i_sat;

    if (i_bypass) begin
      bf_valid = i_valid;
    end else if (second_half) begin
      // combine: the sum leaves now, the difference waits in the line
      if (i_valid) begin
        bf_valid  = 1'b1;
        bf_re     = top_re;
        bf_im     = top_im;
        bf_sat    = sat_add(u_sat, {1'b0, hit_top_re} + {1'b0, hit_top_im});
        mem_write = 1'b1;
        mem_wdata = {sat_add(i_sat, {1'b0, hit_bot_re} + {1'b0, hit_bot_im}), bot_im, bot_re};
        if (pos_r == LAST_POS) begin
          pos_nxt   = '0;
          drain_nxt = '0;
        end else begin
          pos_nxt = pos_r + 1'b1;
        end
      end
    end else begin
      // first half: drain the previous block, store the new samples
      if (draining) begin
        bf_valid = 1'b1;
        {bf_sat, bf_im, bf_re} = stored;
        drain_nxt = drain_r + 1'b1;
      end
      if (i_valid) begin
        mem_write = 1'b1;
        pos_nxt   = pos_r + 1'b1;
      end
    end

    if (!i_tick) begin
      pos_nxt   = pos_r;
      drain_nxt = drain_r;
      mem_write = 1'b0;
      bf_valid  = 1'b0;
    end
    if (i_clear) begin
      pos_nxt   = '0;
      drain_nxt = DRAIN_DONE;
      mem_write = 1'b0;
    end

    // address of the word the next state reads
    if (pos_nxt >= HALF) begin
      read_addr_nxt = ADDR_W'(pos_nxt & POS_W'(DELAY - 1));
    end else if (drain_nxt != DRAIN_DONE) begin
      read_addr_nxt = ADDR_W'(drain_nxt & DRAIN_W'(DELAY - 1));
    end else begin
      read_addr_nxt = ADDR_W'(pos_nxt & POS_W'(DELAY - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r   <= '0;
      drain_r <= DRAIN_DONE;
    end else begin
      pos_r   <= pos_nxt;
      drain_r <= drain_nxt;
    end
  end

  // ===========================================================================
  // Delay memory
  // ===========================================================================
  if (USE_RAM) begin : g_ram
    // Read one cycle ahead with the next state's address. The write of a
    // cycle never hits the word read in that cycle, so the data stays good
    // while the stage waits.
    logic unused_read_addr;

    tdbs_ram_1r1w #(
        .DEPTH(DELAY),
        .WIDTH(ITEM_W)
    ) u_delay (
        .i_clk  (i_clk),
        .i_wen  (mem_write),
        .i_waddr(mem_waddr),
        .i_wdata(mem_wdata),
        .i_ren  (1'b1),
        .i_raddr(read_addr_nxt),
        .o_rdata(stored)
    );

    assign unused_read_addr = ^read_addr;
  end else begin : g_flops
    logic [ITEM_W-1:0] delay_r              [DELAY];
    logic              unused_read_addr_nxt;

    always_ff @(posedge i_clk) begin
      if (mem_write) begin
        delay_r[mem_waddr] <= mem_wdata;
      end
    end

    assign stored               = delay_r[read_addr];
    assign unused_read_addr_nxt = ^read_addr_nxt;
  end

  // ===========================================================================
  // Butterfly output register
  // ===========================================================================
  logic                     bf_valid_r;
  logic signed [DATA_W-1:0] bf_re_r;
  logic signed [DATA_W-1:0] bf_im_r;
  logic        [ SAT_W-1:0] bf_sat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bf_valid_r <= 1'b0;
    end else if (i_clear) begin
      bf_valid_r <= 1'b0;
    end else if (i_tick) begin
      bf_valid_r <= bf_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tick) begin
      bf_re_r  <= bf_re;
      bf_im_r  <= bf_im;
      bf_sat_r <= bf_sat;
    end
  end

  // ===========================================================================
  // Rotator
  // ===========================================================================
  if (STAGE == LAST_STAGE) begin : g_no_rotator
    logic [1:0] unused_rotate;

    assign unused_rotate = i_rotate;
    assign o_valid       = bf_valid_r;
    assign o_re          = bf_re_r;
    assign o_im          = bf_im_r;
    assign o_sat         = bf_sat_r;
  end else begin : g_rotator
    logic [ROT_W-1:0] rot_pos_r;

    // block offset within the pair's first block
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rot_pos_r <= '0;
      end else if (i_clear) begin
        rot_pos_r <= '0;
      end else if (i_tick && bf_valid_r) begin
        rot_pos_r <= rot_pos_r + 1'b1;
      end
    end

    if (HAS_TWIDDLE) begin : g_twiddle
      localparam int unsigned K_W = (DELAY > 1) ? $clog2(DELAY) : 1;

      logic [1:0] quarter;
      logic [K_W-1:0] k;
      logic [K_W+1:0] exponent;
      logic [ROM_INDEX_W-1:0] rom_index;
      logic [2*COEF_W-1:0] rom_value;
      logic multiply;

      logic mul_valid_r;
      logic mul_en_r;
      logic signed [DATA_W-1:0] mul_re_r;
      logic signed [DATA_W-1:0] mul_im_r;
      logic signed [COEF_W-1:0] cos_r;
      logic signed [COEF_W-1:0] sin_r;
      logic [SAT_W-1:0] mul_sat_r;

      logic prod_valid_r;
      logic prod_en_r;
      logic signed [PROD_W-1:0] re_cos_r;
      logic signed [PROD_W-1:0] im_sin_r;
      logic signed [PROD_W-1:0] re_sin_r;
      logic signed [PROD_W-1:0] im_cos_r;
      logic signed [DATA_W-1:0] pass_re_r;
      logic signed [DATA_W-1:0] pass_im_r;
      logic [SAT_W-1:0] prod_sat_r;

      logic signed [PROD_W+1:0] acc_re;
      logic signed [PROD_W+1:0] acc_im;
      logic signed [DATA_W+2:0] rnd_re;
      logic signed [DATA_W+2:0] rnd_im;
      logic hit_re;
      logic hit_im;
      logic signed [DATA_W-1:0] tw_re;
      logic signed [DATA_W-1:0] tw_im;

      logic out_valid_r;
      logic signed [DATA_W-1:0] out_re_r;
      logic signed [DATA_W-1:0] out_im_r;
      logic [SAT_W-1:0] out_sat_r;

      // Exponent of W_(4 DELAY): k * beta(q) after a pair, 2k on the second
      // half of each block of 2 DELAY after the lone stage. Read from W_512.
      always_comb begin
        quarter = 2'((rot_pos_r >> $clog2(DELAY)) & ROT_W'(3));
        k       = K_W'(rot_pos_r & ROT_W'(DELAY - 1));
        if (i_rotate == ROT_LONE) begin
          exponent  = quarter[0] ? (K_W + 2)'(k) << 1 : '0;
          rom_index = ROM_INDEX_W'(SHIFT_W'(k) << STAGE);
        end else begin
          case (quarter)
            2'd1:    exponent = (K_W + 2)'(k) << 1;
            2'd2:    exponent = (K_W + 2)'(k);
            2'd3:    exponent = ((K_W + 2)'(k) << 1) + (K_W + 2)'(k);
            default: exponent = '0;
          endcase
          rom_index = ROM_INDEX_W'(SHIFT_W'(exponent) << PAIR_SHIFT);
        end
        multiply = (i_rotate == ROT_TWIDDLE || i_rotate == ROT_LONE) && exponent != '0;
      end

      tdbs_rfft_twiddle_rom u_rom (
          .i_index(rom_index),
          .o_value(rom_value)
      );

      // multiplier inputs
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          mul_valid_r <= 1'b0;
        end else if (i_clear) begin
          mul_valid_r <= 1'b0;
        end else if (i_tick) begin
          mul_valid_r <= bf_valid_r;
        end
      end

      always_ff @(posedge i_clk) begin
        if (i_tick) begin
          mul_en_r  <= multiply;
          mul_re_r  <= bf_re_r;
          mul_im_r  <= bf_im_r;
          mul_sat_r <= bf_sat_r;
          cos_r     <= rom_value[31:16];
          sin_r     <= rom_value[15:0];
        end
      end

      // products
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          prod_valid_r <= 1'b0;
        end else if (i_clear) begin
          prod_valid_r <= 1'b0;
        end else if (i_tick) begin
          prod_valid_r <= mul_valid_r;
        end
      end

      always_ff @(posedge i_clk) begin
        if (i_tick) begin
          prod_en_r  <= mul_en_r;
          re_cos_r   <= mul_re_r * cos_r;
          im_sin_r   <= mul_im_r * sin_r;
          re_sin_r   <= mul_re_r * sin_r;
          im_cos_r   <= mul_im_r * cos_r;
          pass_re_r  <= mul_re_r;
          pass_im_r  <= mul_im_r;
          prod_sat_r <= mul_sat_r;
        end
      end

      // sum, rnd_15, sat_18
      always_comb begin
        acc_re = (PROD_W + 2)'(re_cos_r) - (PROD_W + 2)'(im_sin_r);
        acc_im = (PROD_W + 2)'(re_sin_r) + (PROD_W + 2)'(im_cos_r);
        rnd_re = (DATA_W + 3)'((acc_re + (PROD_W + 2)'(1 << 14)) >>> 15);
        rnd_im = (DATA_W + 3)'((acc_im + (PROD_W + 2)'(1 << 14)) >>> 15);
        tw_re  = clamp(rnd_re, hit_re);
        tw_im  = clamp(rnd_im, hit_im);
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          out_valid_r <= 1'b0;
        end else if (i_clear) begin
          out_valid_r <= 1'b0;
        end else if (i_tick) begin
          out_valid_r <= prod_valid_r;
        end
      end

      always_ff @(posedge i_clk) begin
        if (i_tick) begin
          if (prod_en_r) begin
            out_re_r  <= tw_re;
            out_im_r  <= tw_im;
            out_sat_r <= sat_add(prod_sat_r, {1'b0, hit_re} + {1'b0, hit_im});
          end else begin
            out_re_r  <= pass_re_r;
            out_im_r  <= pass_im_r;
            out_sat_r <= prod_sat_r;
          end
        end
      end

      assign o_valid = out_valid_r;
      assign o_re    = out_re_r;
      assign o_im    = out_im_r;
      assign o_sat   = out_sat_r;
    end else begin : g_trivial
      logic minus_j;
      logic neg_hit;
      logic signed [DATA_W-1:0] neg_re;
      logic signed [DATA_W-1:0] rot_re;
      logic signed [DATA_W-1:0] rot_im;
      logic [SAT_W-1:0] rot_sat;
      logic rot_valid_r;
      logic signed [DATA_W-1:0] rot_re_r;
      logic signed [DATA_W-1:0] rot_im_r;
      logic [SAT_W-1:0] rot_sat_r;

      // -j on the last quarter of each block of 2 * DELAY
      always_comb begin
        minus_j = i_rotate == ROT_MINUS_J
            && (rot_pos_r & ROT_W'(2 * DELAY - 1)) >= ROT_W'(3 * DELAY / 2);
        neg_re = clamp(-(DATA_W + 3)'(bf_re_r), neg_hit);
        rot_re = bf_re_r;
        rot_im = bf_im_r;
        rot_sat = bf_sat_r;
        if (minus_j) begin
          rot_re  = bf_im_r;
          rot_im  = neg_re;
          rot_sat = sat_add(bf_sat_r, {1'b0, neg_hit});
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          rot_valid_r <= 1'b0;
        end else if (i_clear) begin
          rot_valid_r <= 1'b0;
        end else if (i_tick) begin
          rot_valid_r <= bf_valid_r;
        end
      end

      always_ff @(posedge i_clk) begin
        if (i_tick) begin
          rot_re_r  <= rot_re;
          rot_im_r  <= rot_im;
          rot_sat_r <= rot_sat;
        end
      end

      assign o_valid = rot_valid_r;
      assign o_re    = rot_re_r;
      assign o_im    = rot_im_r;
      assign o_sat   = rot_sat_r;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // the first half never overwrites a word that has not drained
  a_drain_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tick && !i_bypass && !second_half && i_valid && draining
                   |-> drain_r >= DRAIN_W'(pos_r));

  // the second half starts only once the previous block has drained
  a_drained_before_combine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_bypass && second_half |-> !draining);

  if (HAS_TWIDDLE) begin : g_twiddle_role
    a_twiddle_role :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bypass || i_rotate != ROT_MINUS_J);
  end else begin : g_trivial_role
    a_trivial_role :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_rotate != ROT_TWIDDLE && i_rotate != ROT_LONE);
  end

  if (2 ** DRAIN_W - 1 > DELAY) begin : g_drain_range
    a_drain_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) drain_r <= DRAIN_DONE);
  end
`endif

endmodule
