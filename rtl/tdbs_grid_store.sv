// =============================================================================
// tdbs_grid_store.sv : grid storage, decay pass and max-hold merge
// =============================================================================

// Word {row, column / 8} holds eight cells, column c in lane c mod 8. Decay
// and merge share one read-modify-write pipeline: read in S0, modify in S1,
// write from W. A word read while one of the two writes ahead of it is to
// the same word takes that write's data instead, and the RAM read is
// skipped when it would meet the write on the same edge.
module tdbs_grid_store
  import tdbs_pkg::*;
#(
    parameter  int unsigned ROT_W  = 30,
    localparam int unsigned ADDR_W = 13,
    localparam int unsigned LANES  = 8,
    localparam int unsigned WORD_W = LANES * LOG_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    // decay pass
    input  logic                    i_decay_start,
    input  logic                    i_clear,
    input  logic        [      7:0] i_old_origin_x,
    input  logic        [      7:0] i_old_origin_y,
    input  logic signed [      9:0] i_shift_x,
    input  logic signed [      9:0] i_shift_y,
    input  logic        [LOG_W-1:0] i_decay,
    output logic                    o_decay_issued,

    // mapped cells
    input logic                    i_cell_valid,
    input logic signed [ROT_W-1:0] i_comp_x,
    input logic signed [ROT_W-1:0] i_comp_y,
    input logic        [LOG_W-1:0] i_power,
    input logic        [     15:0] i_pos_x,
    input logic        [     15:0] i_pos_y,

    // write-out reads
    input  logic              i_out_ren,
    input  logic [ADDR_W-1:0] i_out_raddr,
    output logic [WORD_W-1:0] o_rdata,

    output logic o_busy
);

  typedef enum logic {
    OP_DECAY,
    OP_MERGE
  } op_e;

  localparam logic [ADDR_W-1:0] LAST_ADDR = '1;

  // ===========================================================================
  // Decay address generator
  // ===========================================================================
  logic                     gen_active_r;
  logic                     gen_active_nxt;
  logic        [ADDR_W-1:0] gen_addr_r;
  logic        [ADDR_W-1:0] gen_addr_nxt;
  logic                     gen_clear_r;
  logic        [       7:0] gen_origin_x_r;
  logic        [       7:0] gen_origin_y_r;
  logic signed [       9:0] gen_shift_x_r;
  logic signed [       9:0] gen_shift_y_r;
  logic        [ LOG_W-1:0] decay_r;
  logic                     issued_r;
  logic                     issued_nxt;

  logic        [       7:0] gen_row;
  logic        [       4:0] gen_word;
  logic                     row_keep;
  logic        [ LANES-1:0] gen_keep;

  always_comb begin
    gen_active_nxt = gen_active_r;
    gen_addr_nxt   = gen_addr_r;
    issued_nxt     = 1'b0;

    if (i_decay_start) begin
      gen_active_nxt = 1'b1;
      gen_addr_nxt   = '0;
    end else if (gen_active_r) begin
      gen_addr_nxt = gen_addr_r + 1'b1;
      if (gen_addr_r == LAST_ADDR) begin
        gen_active_nxt = 1'b0;
        issued_nxt     = 1'b1;
      end
    end

    if (i_abort) begin
      gen_active_nxt = 1'b0;
      issued_nxt     = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_active_r <= 1'b0;
      issued_r     <= 1'b0;
    end else begin
      gen_active_r <= gen_active_nxt;
      issued_r     <= issued_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    gen_addr_r <= gen_addr_nxt;
    if (i_decay_start) begin
      gen_clear_r    <= i_clear;
      gen_origin_x_r <= i_old_origin_x;
      gen_origin_y_r <= i_old_origin_y;
      gen_shift_x_r  <= i_shift_x;
      gen_shift_y_r  <= i_shift_y;
      decay_r        <= i_decay;
    end
  end

  // A cell stays when its offset u from the old origin satisfies
  // shift <= u <= 255 + shift, that is when u - shift fits in 8 bits.
  function automatic logic keeps(input logic [7:0] index, input logic [7:0] origin,
                                 input logic signed [9:0] shift);
    logic        [7:0] offset;
    logic signed [9:0] moved;
    offset = index - origin;
    moved  = $signed({2'b00, offset}) - shift;
    return moved >= 10'sd0 && moved <= 10'sd255;
  endfunction

  always_comb begin
    gen_row  = gen_addr_r[ADDR_W-1:5];
    gen_word = gen_addr_r[4:0];
    row_keep = !gen_clear_r && keeps(gen_row, gen_origin_y_r, gen_shift_y_r);
    for (int lane = 0; lane < LANES; lane++) begin
      gen_keep[lane] = row_keep && keeps({gen_word, 3'(lane)}, gen_origin_x_r, gen_shift_x_r);
    end
  end

  // ===========================================================================
  // Cell placement
  // ===========================================================================
  // The position comes in as P >>> 8 (Q.8 cells). i - W_x is
  // ((fraction + comp_x) >>> 8) + 128, and the storage column is the whole
  // cells of P plus the same step.
  logic signed [  ROT_W:0] place_sum_x;
  logic signed [  ROT_W:0] place_sum_y;
  logic signed [ROT_W-8:0] place_cells_x;
  logic signed [ROT_W-8:0] place_cells_y;
  logic                    place_inside;
  logic        [      7:0] place_col;
  logic        [      7:0] place_row;

  always_comb begin
    place_sum_x = (ROT_W + 1)'($signed({1'b0, i_pos_x[7:0]})) + (ROT_W + 1)'(i_comp_x);
    place_sum_y = (ROT_W + 1)'($signed({1'b0, i_pos_y[7:0]})) + (ROT_W + 1)'(i_comp_y);
    place_cells_x = (ROT_W - 7)'(place_sum_x >>> 8);
    place_cells_y = (ROT_W - 7)'(place_sum_y >>> 8);
    place_inside  = place_cells_x >= -(ROT_W - 7)'(128) && place_cells_x <= (ROT_W - 7)'(127)
        && place_cells_y >= -(ROT_W - 7)'(128) && place_cells_y <= (ROT_W - 7)'(127);
    place_col = i_pos_x[15:8] + place_cells_x[7:0];
    place_row = i_pos_y[15:8] + place_cells_y[7:0];
  end

  // ===========================================================================
  // S0: read
  // ===========================================================================
  logic              s0_valid_r;
  logic              s0_valid_nxt;
  op_e               s0_op_r;
  op_e               s0_op_nxt;
  logic [ADDR_W-1:0] s0_addr_r;
  logic [ADDR_W-1:0] s0_addr_nxt;
  logic [       2:0] s0_lane_r;
  logic [       2:0] s0_lane_nxt;
  logic [ LOG_W-1:0] s0_power_r;
  logic [ LANES-1:0] s0_keep_r;

  logic              w_valid_r;
  logic [ADDR_W-1:0] w_addr_r;
  logic [WORD_W-1:0] w_data_r;
  logic              wp_valid_r;
  logic [ADDR_W-1:0] wp_addr_r;
  logic [WORD_W-1:0] wp_data_r;

  logic              s0_ren;
  logic              ram_ren;
  logic [ADDR_W-1:0] ram_raddr;
  logic [WORD_W-1:0] ram_rdata;

  always_comb begin
    s0_valid_nxt = 1'b0;
    s0_op_nxt    = OP_DECAY;
    s0_addr_nxt  = gen_addr_r;
    s0_lane_nxt  = '0;
    if (gen_active_r) begin
      s0_valid_nxt = 1'b1;
    end else if (i_cell_valid && place_inside) begin
      s0_valid_nxt = 1'b1;
      s0_op_nxt    = OP_MERGE;
      s0_addr_nxt  = {place_row, place_col[7:3]};
      s0_lane_nxt  = place_col[2:0];
    end
    if (i_abort) begin
      s0_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= s0_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    s0_op_r    <= s0_op_nxt;
    s0_addr_r  <= s0_addr_nxt;
    s0_lane_r  <= s0_lane_nxt;
    s0_power_r <= i_power;
    s0_keep_r  <= gen_keep;
  end

  assign s0_ren    = s0_valid_r && !(w_valid_r && w_addr_r == s0_addr_r);
  assign ram_ren   = s0_ren || i_out_ren;
  assign ram_raddr = i_out_ren ? i_out_raddr : s0_addr_r;

  tdbs_ram_1r1w #(
      .DEPTH(1 << ADDR_W),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_wen  (w_valid_r),
      .i_waddr(w_addr_r),
      .i_wdata(w_data_r),
      .i_ren  (ram_ren),
      .i_raddr(ram_raddr),
      .o_rdata(ram_rdata)
  );

  assign o_rdata = ram_rdata;

  // ===========================================================================
  // S1: modify
  // ===========================================================================
  logic              s1_valid_r;
  op_e               s1_op_r;
  logic [ADDR_W-1:0] s1_addr_r;
  logic [       2:0] s1_lane_r;
  logic [ LOG_W-1:0] s1_power_r;
  logic [ LANES-1:0] s1_keep_r;
  logic [WORD_W-1:0] s1_base;
  logic [WORD_W-1:0] s1_word;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_op_r    <= s0_op_r;
    s1_addr_r  <= s0_addr_r;
    s1_lane_r  <= s0_lane_r;
    s1_power_r <= s0_power_r;
    s1_keep_r  <= s0_keep_r;
  end

  // newest copy of the word
  always_comb begin
    if (w_valid_r && w_addr_r == s1_addr_r) begin
      s1_base = w_data_r;
    end else if (wp_valid_r && wp_addr_r == s1_addr_r) begin
      s1_base = wp_data_r;
    end else begin
      s1_base = ram_rdata;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [LOG_W-1:0] value;
      value = s1_base[lane*LOG_W+:LOG_W];
      if (s1_op_r == OP_DECAY) begin
        if (s1_keep_r[lane] && value > decay_r) begin
          s1_word[lane*LOG_W+:LOG_W] = value - decay_r;
        end else begin
          s1_word[lane*LOG_W+:LOG_W] = '0;
        end
      end else if (3'(lane) == s1_lane_r && s1_power_r > value) begin
        s1_word[lane*LOG_W+:LOG_W] = s1_power_r;
      end else begin
        s1_word[lane*LOG_W+:LOG_W] = value;
      end
    end
  end

  // ===========================================================================
  // W: write
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r  <= 1'b0;
      wp_valid_r <= 1'b0;
    end else begin
      w_valid_r  <= s1_valid_r;
      wp_valid_r <= w_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    w_addr_r  <= s1_addr_r;
    w_data_r  <= s1_word;
    wp_addr_r <= w_addr_r;
    wp_data_r <= w_data_r;
  end

  assign o_decay_issued = issued_r;
  assign o_busy         = gen_active_r || s0_valid_r || s1_valid_r || w_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_out_ren && s0_valid_r));

  a_no_read_at_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ram_ren && w_valid_r |-> ram_raddr != w_addr_r);

  a_no_cells_in_decay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_cell_valid && gen_active_r));

  a_decay_start_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_decay_start |-> !o_busy);

  a_out_reads_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_ren |-> !w_valid_r);

  a_decay_runs_through :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_decay_start ##1 !i_abort [* (1 << ADDR_W)] |=> o_decay_issued);
`endif

endmodule
