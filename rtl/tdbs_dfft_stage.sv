// =============================================================================
// tdbs_dfft_stage.sv : one two-lane SDF butterfly stage with rotation
// =============================================================================

module tdbs_dfft_stage #(
    parameter  int unsigned POS         = 0,
    parameter  int unsigned MAX_STREAMS = 48,
    localparam int unsigned DEPTH       = (1 << (7 - POS)) * MAX_STREAMS,
    localparam int unsigned ADDR_W      = $clog2(DEPTH),
    localparam int unsigned DATA_W      = 18,
    localparam int unsigned WORD_W      = 4 * DATA_W
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_clear,
    input  logic              i_start,
    input  logic              i_en_nxt,
    input  logic              i_active,
    input  logic [       1:0] i_rot,
    input  logic              i_scale,
    input  logic [ADDR_W-1:0] i_delay_last,
    input  logic              i_delay_real,
    input  logic [WORD_W-1:0] i_x,
    input  logic [       7:0] i_pos,
    input  logic              i_real,
    output logic [WORD_W-1:0] o_y,
    output logic [       7:0] o_pos,
    output logic              o_real,
    output logic [       3:0] o_sat
);

  // Rotation roles, shared with tdbs_dfft
  localparam logic [1:0] ROT_MINUS_J = 2'd1;
  localparam logic [1:0] ROT_TWIDDLE = 2'd2;
  localparam logic [1:0] ROT_LONE = 2'd3;

  localparam bit HAS_TWIDDLE = POS % 2 == 1 && POS < 7;
  localparam bit HAS_MINUS_J = POS % 2 == 0 && POS < 7;
  localparam int unsigned HALF_BIT = 7 - POS;
  localparam int unsigned QUARTER_BIT = (HALF_BIT > 0) ? HALF_BIT - 1 : 0;
  localparam int unsigned WIDE_W = DATA_W + 4;
  localparam logic [7:0] HALF = 8'(1 << HALF_BIT);
  localparam int unsigned RE = 0;
  localparam int unsigned IM = 1;

  localparam logic signed [DATA_W-1:0] DATA_MAX = {1'b0, {(DATA_W - 1) {1'b1}}};
  localparam logic signed [DATA_W-1:0] DATA_MIN = {1'b1, {(DATA_W - 1) {1'b0}}};

  typedef logic signed [DATA_W-1:0] data_t;
  typedef data_t [1:0] cplx_t;
  typedef cplx_t [1:0] lanes_t;

  // The value is outside the data range when its bits above the data sign
  // are not copies of it.
  function automatic logic over_top(input logic [WIDE_W-DATA_W:0] top);
    return !(&top) && |top;
  endfunction

  function automatic data_t sat_data(input logic signed [WIDE_W-1:0] value);
    if (over_top(value[WIDE_W-1:DATA_W-1])) begin
      return value[WIDE_W-1] ? DATA_MIN : DATA_MAX;
    end
    return value[DATA_W-1:0];
  endfunction

  // Every stage registers its own copy of the advance enable, so that no one
  // net drives the flops and delay-line macros of all stages
  logic en_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      en_r <= 1'b0;
    end else begin
      en_r <= i_en_nxt;
    end
  end

  // ===========================================================================
  // Delay line
  // ===========================================================================
  // The line lives in a one-port RAM of two-entry words, so it can sit in
  // wide single-port macros. An odd advance reads the word of the next two
  // entries, and an even advance writes the pair completed by the two
  // advances before it. The line length is always even.
  localparam int unsigned PAIR_DEPTH = DEPTH / 2;
  localparam int unsigned PAIR_ADDR_W = ADDR_W - 1;

  logic [     ADDR_W-1:0]             wr_ptr_r;
  logic [     ADDR_W-1:0]             rd_ptr;
  logic                               rd_fresh_r;
  logic [            1:0][WORD_W-1:0] dl_rdata;
  logic [            1:0][WORD_W-1:0] dl_hold_r;
  logic [            1:0][WORD_W-1:0] dl_pair;
  logic [            1:0][WORD_W-1:0] wr_pair_r;
  logic [     WORD_W-1:0]             dl_word;
  logic [     WORD_W-1:0]             wr_word;
  logic                               dl_access;
  logic                               dl_read;
  logic                               dl_write;
  logic [PAIR_ADDR_W-1:0]             dl_addr;

  always_comb begin
    dl_access = en_r && i_active;
    rd_ptr    = (wr_ptr_r == i_delay_last) ? '0 : wr_ptr_r + 1'b1;
    dl_read   = dl_access && wr_ptr_r[0];
    dl_write  = dl_access && !wr_ptr_r[0];
    if (dl_read) begin
      dl_addr = rd_ptr[ADDR_W-1:1];
    end else if (wr_ptr_r == '0) begin
      dl_addr = i_delay_last[ADDR_W-1:1];
    end else begin
      dl_addr = wr_ptr_r[ADDR_W-1:1] - 1'b1;
    end
    dl_pair = rd_fresh_r ? dl_rdata : dl_hold_r;
    dl_word = dl_pair[wr_ptr_r[0]];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      wr_ptr_r <= '0;
    end else if (dl_access) begin
      wr_ptr_r <= rd_ptr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_fresh_r <= 1'b0;
    end else begin
      rd_fresh_r <= dl_read;
    end
  end

  always_ff @(posedge i_clk) begin
    dl_hold_r <= dl_pair;
    if (dl_access) begin
      wr_pair_r[wr_ptr_r[0]] <= wr_word;
    end
  end

  tdbs_ram_sp #(
      .DEPTH(PAIR_DEPTH),
      .WIDTH(2 * WORD_W)
  ) u_delay (
      .i_clk  (i_clk),
      .i_en   (dl_read || dl_write),
      .i_we   (dl_write),
      .i_addr (dl_addr),
      .i_wdata(wr_pair_r),
      .o_rdata(dl_rdata)
  );

  // ===========================================================================
  // Butterfly
  // ===========================================================================
  lanes_t                   delayed;
  lanes_t                   bf_out;
  lanes_t                   bf_store;
  logic                     phase;
  logic        [       7:0] bf_sat_flags;
  logic        [       3:0] bf_sat_count;
  lanes_t                   x_in;
  logic signed [WIDE_W-1:0] sum;
  logic signed [WIDE_W-1:0] dif;

  always_comb begin
    delayed      = lanes_t'(dl_word);
    x_in         = lanes_t'(i_x);
    phase        = i_pos[HALF_BIT];
    bf_out       = x_in;
    bf_store     = x_in;
    bf_sat_flags = '0;
    sum          = '0;
    dif          = '0;

    for (int lane = 0; lane < 2; lane++) begin
      for (int part = 0; part < 2; part++) begin
        sum = WIDE_W'($signed(delayed[lane][part])) + WIDE_W'($signed(x_in[lane][part]));
        dif = WIDE_W'($signed(delayed[lane][part])) - WIDE_W'($signed(x_in[lane][part]));
        if (i_scale) begin
          sum = (sum + WIDE_W'(1)) >>> 1;
          dif = (dif + WIDE_W'(1)) >>> 1;
        end
        if (i_active) begin
          bf_out[lane][part]   = phase ? sat_data(sum) : delayed[lane][part];
          bf_store[lane][part] = phase ? sat_data(dif) : x_in[lane][part];
        end
        bf_sat_flags[4*lane+2*part]   = over_top(sum[WIDE_W-1:DATA_W-1]);
        bf_sat_flags[4*lane+2*part+1] = over_top(dif[WIDE_W-1:DATA_W-1]);
      end
    end

    wr_word      = WORD_W'(bf_store);
    bf_sat_count = '0;
    if (en_r && i_active && phase && i_real) begin
      for (int i = 0; i < 8; i++) begin
        bf_sat_count = bf_sat_count + 4'(bf_sat_flags[i]);
      end
    end
  end

  lanes_t       bf_r;
  logic   [7:0] bf_pos_r;
  logic         bf_real_r;

  always_ff @(posedge i_clk) begin
    if (en_r) begin
      bf_r     <= bf_out;
      bf_pos_r <= i_active ? i_pos - HALF : i_pos;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      bf_real_r <= 1'b0;
    end else if (en_r) begin
      bf_real_r <= i_active ? i_delay_real : i_real;
    end
  end

  // ===========================================================================
  // Trivial rotation
  // ===========================================================================
  lanes_t       turned;
  logic         turn;
  logic   [3:0] turn_sat_count;

  always_comb begin
    turned         = bf_r;
    turn           = 1'b0;
    turn_sat_count = '0;
    if (HAS_MINUS_J) begin
      turn = i_rot == ROT_MINUS_J && bf_pos_r[HALF_BIT] && bf_pos_r[QUARTER_BIT];
    end
    if (turn) begin
      for (int lane = 0; lane < 2; lane++) begin
        turned[lane][RE] = bf_r[lane][IM];
        turned[lane][IM] = (bf_r[lane][RE] == DATA_MIN) ? DATA_MAX : -$signed(bf_r[lane][RE]);
        if (en_r && bf_real_r && bf_r[lane][RE] == DATA_MIN) begin
          turn_sat_count = turn_sat_count + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Twiddle rotation
  // ===========================================================================
  if (HAS_TWIDDLE) begin : g_twiddle
    localparam int unsigned K_W = 7 - POS;
    localparam int unsigned PROD_W = DATA_W + 16;

    logic        [       1:0] quarter;
    logic        [   K_W-1:0] offset;
    logic        [       8:0] exponent;
    logic        [       7:0] rom_index;
    logic        [      31:0] rom_value;

    lanes_t                   rot1_r;
    lanes_t                   rot2_r;
    lanes_t                   rot3_r;
    lanes_t                   rot4_r;
    logic        [       7:0] rom_index_r;
    logic                     tw1_r;
    logic                     tw2_r;
    logic                     tw3_r;
    logic        [       3:0] real_r;
    logic        [       7:0] pos1_r;
    logic        [       7:0] pos2_r;
    logic        [       7:0] pos3_r;
    logic        [       7:0] pos4_r;
    logic signed [      15:0] cos_r;
    logic signed [      15:0] sin_r;
    logic signed [PROD_W-1:0] prod_r      [2][4];
    logic        [       3:0] turn_sat_r;
    logic        [       3:0] twiddle_sat;

    // Exponent of W_M: k * beta(q) with beta = (0, 2, 1, 3) after a pair,
    // 2k on the second half of each block of M / 2 after the lone stage
    always_comb begin
      quarter = bf_pos_r[8-POS-:2];
      offset  = bf_pos_r[K_W-1:0];
      if (i_rot == ROT_LONE) begin
        exponent = quarter[0] ? 9'(offset) << 1 : '0;
      end else begin
        case (quarter)
          2'd0:    exponent = '0;
          2'd1:    exponent = 9'(offset) << 1;
          2'd2:    exponent = 9'(offset);
          default: exponent = 9'(offset) + (9'(offset) << 1);
        endcase
      end
      rom_index = 8'(exponent << (POS - 1));
    end

    tdbs_dfft_twiddle_rom u_rom (
        .i_index(rom_index_r),
        .o_value(rom_value)
    );

    always_ff @(posedge i_clk) begin
      if (en_r) begin
        rot1_r      <= turned;
        pos1_r      <= bf_pos_r;
        rom_index_r <= rom_index;
        tw1_r       <= (i_rot == ROT_TWIDDLE || i_rot == ROT_LONE) && exponent != '0;

        rot2_r      <= rot1_r;
        pos2_r      <= pos1_r;
        cos_r       <= rom_value[31:16];
        sin_r       <= rom_value[15:0];
        tw2_r       <= tw1_r;

        for (int lane = 0; lane < 2; lane++) begin
          prod_r[lane][0] <= $signed(rot2_r[lane][RE]) * cos_r;
          prod_r[lane][1] <= $signed(rot2_r[lane][IM]) * sin_r;
          prod_r[lane][2] <= $signed(rot2_r[lane][RE]) * sin_r;
          prod_r[lane][3] <= $signed(rot2_r[lane][IM]) * cos_r;
        end
        rot3_r <= rot2_r;
        pos3_r <= pos2_r;
        tw3_r  <= tw2_r;
      end
    end

    // rotated output: sat_18(rnd_15(.)) of the complex product
    lanes_t rotated;
    logic signed [PROD_W:0] acc;
    logic signed [WIDE_W-1:0] scaled;

    always_comb begin
      rotated     = rot3_r;
      twiddle_sat = '0;
      acc         = '0;
      scaled      = '0;
      for (int lane = 0; lane < 2; lane++) begin
        for (int part = 0; part < 2; part++) begin
          if (part == RE) begin
            acc = (PROD_W + 1)'(prod_r[lane][0]) - (PROD_W + 1)'(prod_r[lane][1]);
          end else begin
            acc = (PROD_W + 1)'(prod_r[lane][2]) + (PROD_W + 1)'(prod_r[lane][3]);
          end
          scaled = WIDE_W'((acc + (PROD_W + 1)'(1 << 14)) >>> 15);
          if (tw3_r) begin
            rotated[lane][part] = sat_data(scaled);
            if (en_r && real_r[2] && over_top(scaled[WIDE_W-1:DATA_W-1])) begin
              twiddle_sat = twiddle_sat + 1'b1;
            end
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (en_r) begin
        rot4_r <= rotated;
        pos4_r <= pos3_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        real_r     <= '0;
        turn_sat_r <= '0;
      end else begin
        if (en_r) begin
          real_r <= {real_r[2:0], bf_real_r};
        end
        turn_sat_r <= turn_sat_count;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        o_sat <= '0;
      end else begin
        o_sat <= bf_sat_count + turn_sat_r + twiddle_sat;
      end
    end

    assign o_y    = WORD_W'(rot4_r);
    assign o_pos  = pos4_r;
    assign o_real = real_r[3];

    // =========================================================================
    // Single-register rotation
    // =========================================================================
  end else begin : g_turn_only
    lanes_t       rot1_r;
    logic   [7:0] pos1_r;
    logic         real1_r;

    always_ff @(posedge i_clk) begin
      if (en_r) begin
        rot1_r <= turned;
        pos1_r <= bf_pos_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_clear) begin
        real1_r <= 1'b0;
        o_sat   <= '0;
      end else begin
        if (en_r) begin
          real1_r <= bf_real_r;
        end
        o_sat <= bf_sat_count + turn_sat_count;
      end
    end

    assign o_y    = WORD_W'(rot1_r);
    assign o_pos  = pos1_r;
    assign o_real = real1_r;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_delay_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) en_r && i_active |-> i_delay_last[0]);

  a_delay_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) en_r && i_active |-> 32'(i_delay_last) < DEPTH);

  a_delay_long_enough :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) en_r && i_active |-> i_delay_last != '0);

  if (!HAS_TWIDDLE) begin : g_no_twiddle_role
    a_no_twiddle_role :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rot != ROT_TWIDDLE);
  end

  if (!HAS_MINUS_J) begin : g_no_turn_role
    a_no_turn_role :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rot != ROT_MINUS_J);
  end

  a_pointer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) en_r && i_active |-> wr_ptr_r <= i_delay_last);
`endif

endmodule
