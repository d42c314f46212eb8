// =============================================================================
// tdbs_grid_out.sv : world-aligned grid write-out
// =============================================================================

// Row y reads the 32 words of storage row W_y + y from word W_x / 8 on. Beat k
// is lanes s to 7 of word k and lanes 0 to s - 1 of word k + 1, s = W_x mod 8.
// The last beat of a row wraps to the row's first word, which is kept and
// used when the next row's first word arrives, so every read gives one beat.
module tdbs_grid_out
  import tdbs_pkg::*;
#(
    localparam int unsigned ADDR_W = 13,
    localparam int unsigned LANES  = 8,
    localparam int unsigned WORD_W = LANES * LOG_W
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_abort,
    input  logic                    i_start,
    input  logic       [ TAG_W-1:0] i_tag,
    input  logic       [       7:0] i_origin_x,
    input  logic       [       7:0] i_origin_y,
    output logic                    o_ren,
    output logic       [ADDR_W-1:0] o_raddr,
    input  logic       [WORD_W-1:0] i_rdata,
    output logic                    o_grid_valid,
    input  logic                    i_grid_ready,
    output grid_beat_t              o_grid,
    output logic                    o_done,
    output logic                    o_busy
);

  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned BEAT_W = $bits(grid_beat_t);

  // ===========================================================================
  // Read issue
  // ===========================================================================
  logic               active_r;
  logic               active_nxt;
  logic               tail_r;
  logic               tail_nxt;
  logic [        7:0] row_r;
  logic [        7:0] row_nxt;
  logic [        4:0] word_r;
  logic [        4:0] word_nxt;
  logic [  TAG_W-1:0] tag_r;
  logic [        7:0] origin_x_r;
  logic [        7:0] origin_y_r;

  logic [COUNT_W-1:0] fifo_count;
  logic               room;
  logic               issue;

  // meta pipeline, one entry per read or tail step
  logic               rd_valid_r;
  logic               rd_tail_r;
  logic [        7:0] rd_row_r;
  logic [        4:0] rd_word_r;
  logic               as_valid_r;
  logic               as_tail_r;
  logic [        7:0] as_row_r;
  logic [        4:0] as_word_r;
  logic [ WORD_W-1:0] as_data_r;

  // A read issued in an abort cycle is dropped behind the RAM, so the abort
  // does not gate the issue and no input port reaches the RAM address
  always_comb begin
    room = COUNT_W'(fifo_count) + COUNT_W'(rd_valid_r) + COUNT_W'(as_valid_r)
        < COUNT_W'(FIFO_DEPTH);
    issue = (active_r || tail_r) && room;

    active_nxt = active_r;
    tail_nxt = tail_r;
    row_nxt = row_r;
    word_nxt = word_r;

    if (i_start) begin
      active_nxt = 1'b1;
      row_nxt    = '0;
      word_nxt   = '0;
    end else if (issue && tail_r) begin
      tail_nxt = 1'b0;
    end else if (issue) begin
      word_nxt = word_r + 1'b1;
      if (word_r == 5'd31) begin
        row_nxt = row_r + 1'b1;
        if (row_r == 8'd255) begin
          active_nxt = 1'b0;
          tail_nxt   = 1'b1;
        end
      end
    end

    if (i_abort) begin
      active_nxt = 1'b0;
      tail_nxt   = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= 1'b0;
      tail_r     <= 1'b0;
      rd_valid_r <= 1'b0;
      as_valid_r <= 1'b0;
    end else begin
      active_r   <= active_nxt;
      tail_r     <= tail_nxt;
      rd_valid_r <= issue;
      as_valid_r <= rd_valid_r && !i_abort;
    end
  end

  always_ff @(posedge i_clk) begin
    row_r     <= row_nxt;
    word_r    <= word_nxt;
    rd_tail_r <= tail_r;
    rd_row_r  <= row_r;
    rd_word_r <= word_r;
    as_tail_r <= rd_tail_r;
    as_row_r  <= rd_row_r;
    as_word_r <= rd_word_r;
    as_data_r <= i_rdata;
    if (i_start) begin
      tag_r      <= i_tag;
      origin_x_r <= i_origin_x;
      origin_y_r <= i_origin_y;
    end
  end

  assign o_ren   = issue && !tail_r;
  assign o_raddr = {origin_y_r + row_r, origin_x_r[7:3] + word_r};

  // ===========================================================================
  // Beat assembly
  // ===========================================================================
  logic       [  WORD_W-1:0] prev_word_r;
  logic       [  WORD_W-1:0] first_word_r;
  logic       [2*WORD_W-1:0] pair;
  logic                      push;
  grid_beat_t                beat;

  always_comb begin
    beat     = '0;
    beat.tag = tag_r;
    push     = 1'b0;
    if (as_tail_r) begin
      pair      = {first_word_r, prev_word_r};
      beat.row  = 8'd255;
      beat.last = 1'b1;
      push      = as_valid_r;
    end else if (as_word_r == '0) begin
      pair     = {first_word_r, prev_word_r};
      beat.row = as_row_r - 1'b1;
      push     = as_valid_r && as_row_r != '0;
    end else begin
      pair     = {as_data_r, prev_word_r};
      beat.row = as_row_r;
      push     = as_valid_r;
    end
    beat.data = pair[LOG_W*origin_x_r[2:0]+:WORD_W];
  end

  always_ff @(posedge i_clk) begin
    if (as_valid_r && !as_tail_r) begin
      prev_word_r <= as_data_r;
      if (as_word_r == '0) begin
        first_word_r <= as_data_r;
      end
    end
  end

  // ===========================================================================
  // Output queue
  // ===========================================================================
  logic       fifo_ready;
  logic       fifo_valid;
  logic       pop;
  grid_beat_t head;
  logic       done_r;
  logic       abort_r;

  tdbs_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push && !i_abort),
      .o_ready(fifo_ready),
      .i_data (beat),
      .o_valid(fifo_valid),
      .i_ready(i_grid_ready || abort_r),
      .o_data (head),
      .o_count(fifo_count)
  );

  // Beats left in the queue at a flush are dropped, not sent. The output
  // sees the abort a cycle late, so no input reaches o_grid_valid without a
  // register.
  assign pop          = fifo_valid && i_grid_ready && !abort_r;
  assign o_grid_valid = fifo_valid && !abort_r;
  assign o_grid       = head;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r  <= 1'b0;
      abort_r <= 1'b0;
    end else begin
      done_r  <= pop && head.last;
      abort_r <= i_abort;
    end
  end

  assign o_done = done_r;
  assign o_busy = active_r || tail_r || rd_valid_r || as_valid_r || fifo_valid;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> fifo_ready);

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !o_busy);

  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_grid_valid && !i_grid_ready && !abort_r |=> abort_r || o_grid_valid && $stable(
      o_grid
  ));

  // The queue never holds more than the reads it has room for
  a_room_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   COUNT_W'(fifo_count) + COUNT_W'(rd_valid_r) + COUNT_W'(as_valid_r) <=
                   COUNT_W'(FIFO_DEPTH));

  // The tail step reads nothing and comes after the last row
  a_tail_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tail_r |-> !active_r && !o_ren);
`endif

endmodule
