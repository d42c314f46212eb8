// =============================================================================
// tdbs_grid_store.sv : grid storage, decay pass and max-hold merge
// =============================================================================

// The grid sits in a one-port RAM whose word {row, column / 16} holds
// sixteen cells, column c in lane c mod 16. Decay and merge share one
// read-modify-write pipeline: read in S0, then modify and write back in S1
// as the word leaves the RAM. An operation takes two cycles, so cells
// arrive at most every other cycle and the decay pass issues a word every
// other cycle. A read always follows the write before it, so it needs no
// bypass. Write-out reads return half a word, eight cells.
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

  localparam int unsigned RAM_LANES = 2 * LANES;
  localparam int unsigned RAM_WORD_W = RAM_LANES * LOG_W;
  localparam int unsigned RAM_ADDR_W = ADDR_W - 1;
  localparam logic [RAM_ADDR_W-1:0] LAST_ADDR = '1;

  // ===========================================================================
  // Decay address generator
  // ===========================================================================
  logic                         gen_active_r;
  logic                         gen_active_nxt;
  logic                         gen_issue_r;
  logic                         gen_issue_nxt;
  logic        [RAM_ADDR_W-1:0] gen_addr_r;
  logic        [RAM_ADDR_W-1:0] gen_addr_nxt;
  logic                         gen_clear_r;
  logic        [           7:0] gen_origin_x_r;
  logic        [           7:0] gen_origin_y_r;
  logic signed [           9:0] gen_shift_x_r;
  logic signed [           9:0] gen_shift_y_r;
  logic        [     LOG_W-1:0] decay_r;
  logic                         issued_r;
  logic                         issued_nxt;

  logic        [           7:0] gen_row;
  logic        [           3:0] gen_word;
  logic                         row_keep;
  logic        [ RAM_LANES-1:0] gen_keep;

  always_comb begin
    gen_active_nxt = gen_active_r;
    gen_issue_nxt  = 1'b0;
    gen_addr_nxt   = gen_addr_r;
    issued_nxt     = 1'b0;

    if (i_decay_start) begin
      gen_active_nxt = 1'b1;
      gen_addr_nxt   = '0;
    end else if (gen_active_r) begin
      gen_issue_nxt = !gen_issue_r;
      if (gen_issue_r) begin
        gen_addr_nxt = gen_addr_r + 1'b1;
        if (gen_addr_r == LAST_ADDR) begin
          gen_active_nxt = 1'b0;
          gen_issue_nxt  = 1'b0;
          issued_nxt     = 1'b1;
        end
      end
    end

    if (i_abort) begin
      gen_active_nxt = 1'b0;
      gen_issue_nxt  = 1'b0;
      issued_nxt     = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_active_r <= 1'b0;
      gen_issue_r  <= 1'b0;
      issued_r     <= 1'b0;
    end else begin
      gen_active_r <= gen_active_nxt;
      gen_issue_r  <= gen_issue_nxt;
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
    gen_row  = gen_addr_r[RAM_ADDR_W-1:4];
    gen_word = gen_addr_r[3:0];
    row_keep = !gen_clear_r && keeps(gen_row, gen_origin_y_r, gen_shift_y_r);
    for (int lane = 0; lane < RAM_LANES; lane++) begin
      gen_keep[lane] = row_keep && keeps({gen_word, 4'(lane)}, gen_origin_x_r, gen_shift_x_r);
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
  logic                  s0_valid_r;
  logic                  s0_valid_nxt;
  op_e                   s0_op_r;
  op_e                   s0_op_nxt;
  logic [RAM_ADDR_W-1:0] s0_addr_r;
  logic [RAM_ADDR_W-1:0] s0_addr_nxt;
  logic [           3:0] s0_lane_r;
  logic [           3:0] s0_lane_nxt;
  logic [     LOG_W-1:0] s0_power_r;
  logic [ RAM_LANES-1:0] s0_keep_r;

  logic                  ram_en;
  logic                  ram_we;
  logic [RAM_ADDR_W-1:0] ram_addr;
  logic [RAM_WORD_W-1:0] ram_rdata;
  logic                  out_half_r;

  always_comb begin
    s0_valid_nxt = 1'b0;
    s0_op_nxt    = OP_DECAY;
    s0_addr_nxt  = gen_addr_r;
    s0_lane_nxt  = '0;
    if (gen_active_r) begin
      s0_valid_nxt = gen_issue_r;
    end else if (i_cell_valid && place_inside) begin
      s0_valid_nxt = 1'b1;
      s0_op_nxt    = OP_MERGE;
      s0_addr_nxt  = {place_row, place_col[7:4]};
      s0_lane_nxt  = place_col[3:0];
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
    if (i_out_ren) begin
      out_half_r <= i_out_raddr[0];
    end
  end

  // ===========================================================================
  // S1: modify and write
  // ===========================================================================
  logic                  s1_valid_r;
  op_e                   s1_op_r;
  logic [RAM_ADDR_W-1:0] s1_addr_r;
  logic [           3:0] s1_lane_r;
  logic [     LOG_W-1:0] s1_power_r;
  logic [ RAM_LANES-1:0] s1_keep_r;
  logic [RAM_WORD_W-1:0] s1_word;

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

  always_comb begin
    for (int lane = 0; lane < RAM_LANES; lane++) begin
      logic [LOG_W-1:0] value;
      value = ram_rdata[lane*LOG_W+:LOG_W];
      if (s1_op_r == OP_DECAY) begin
        if (s1_keep_r[lane] && value > decay_r) begin
          s1_word[lane*LOG_W+:LOG_W] = value - decay_r;
        end else begin
          s1_word[lane*LOG_W+:LOG_W] = '0;
        end
      end else if (4'(lane) == s1_lane_r && s1_power_r > value) begin
        s1_word[lane*LOG_W+:LOG_W] = s1_power_r;
      end else begin
        s1_word[lane*LOG_W+:LOG_W] = value;
      end
    end
  end

  // ===========================================================================
  // RAM
  // ===========================================================================
  always_comb begin
    ram_en = s1_valid_r || s0_valid_r || i_out_ren;
    ram_we = s1_valid_r;
    if (s1_valid_r) begin
      ram_addr = s1_addr_r;
    end else if (i_out_ren) begin
      ram_addr = i_out_raddr[ADDR_W-1:1];
    end else begin
      ram_addr = s0_addr_r;
    end
  end

  tdbs_ram_sp #(
      .DEPTH(1 << RAM_ADDR_W),
      .WIDTH(RAM_WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(s1_word),
      .o_rdata(ram_rdata)
  );

  assign o_rdata        = ram_rdata[out_half_r*WORD_W+:WORD_W];

  assign o_decay_issued = issued_r;
  assign o_busy         = gen_active_r || s0_valid_r || s1_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_out_ren && s0_valid_r));

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(s1_valid_r && (s0_valid_r || i_out_ren)));

  a_cell_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cell_valid |=> !i_cell_valid);

  a_no_cells_in_decay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_cell_valid && gen_active_r));

  a_decay_start_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_decay_start |-> !o_busy);

  a_out_reads_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_out_ren |-> !s1_valid_r);

  a_decay_runs_through :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_decay_start ##1 !i_abort [* (1 << ADDR_W)] |=> o_decay_issued);

  a_shift_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_decay_start && !i_clear |-> i_shift_x >= -10'sd256 && i_shift_x <= 10'sd256 &&
                   i_shift_y >= -10'sd256 && i_shift_y <= 10'sd256);
`endif

endmodule
