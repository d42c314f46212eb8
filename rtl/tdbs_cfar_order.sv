// =============================================================================
// tdbs_cfar_order.sv : ordered-statistic window of the CFAR
// =============================================================================

module tdbs_cfar_order
  import tdbs_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic [      1:0] i_guard,
    input  logic [      4:0] i_rank_k,
    // Averaged cells
    input  logic             i_valid,
    input  logic             i_decide,
    input  logic             i_last,
    input  logic [DOP_W-1:0] i_dop,
    input  logic [BIN_W-1:0] i_bin,
    input  logic [LOG_W-1:0] i_cell,
    input  logic [LOG_W-1:0] i_ca,
    // Cell under test and its levels
    output logic             o_valid,
    output logic             o_last,
    output logic [DOP_W-1:0] o_dop,
    output logic [BIN_W-1:0] o_bin,
    output logic [LOG_W-1:0] o_level,
    output logic [LOG_W-1:0] o_cell,
    output logic [LOG_W-1:0] o_ca
);

  localparam int unsigned WINDOW = 31;
  localparam int unsigned RANK_W = 5;

  // ===========================================================================
  // Window
  // ===========================================================================

  // Position 30 holds the newest bin d + g + 12, the cell under test sits at
  // 18 - g. before_r[x][y] is set when the value at y sorts before the value
  // at x, with ties going to the older (lower) position, so the ranks of the
  // members are distinct.
  logic [ LOG_W-1:0] win_level_r  [WINDOW];
  logic [ LOG_W-1:0] win_ca_r     [WINDOW];
  logic [WINDOW-1:0] before_r     [WINDOW];
  logic [WINDOW-1:0] member;
  logic [WINDOW-1:0] newer_le;
  logic              win_valid_r;
  logic              win_decide_r;
  logic              win_last_r;
  logic [ DOP_W-1:0] win_dop_r;
  logic [ BIN_W-1:0] win_bin_r;

  always_comb begin
    member = '0;
    for (int pos = 0; pos < WINDOW; pos++) begin
      if (pos >= 19) begin
        member[pos] = 1'b1;
      end
      if (pos >= 6 - 2 * int'(i_guard) && pos <= 17 - 2 * int'(i_guard)) begin
        member[pos] = 1'b1;
      end
    end
    newer_le = '0;
    for (int pos = 0; pos < WINDOW - 1; pos++) begin
      newer_le[pos] = win_level_r[pos+1] <= i_cell;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      for (int x = 0; x < WINDOW - 1; x++) begin
        win_level_r[x] <= win_level_r[x+1];
        win_ca_r[x]    <= win_ca_r[x+1];
        for (int y = 0; y < WINDOW - 1; y++) begin
          before_r[x][y] <= before_r[x+1][y+1];
        end
        before_r[x][WINDOW-1] <= !newer_le[x];
        before_r[WINDOW-1][x] <= newer_le[x];
      end
      before_r[WINDOW-1][WINDOW-1] <= 1'b0;
      win_level_r[WINDOW-1]        <= i_cell;
      win_ca_r[WINDOW-1]           <= i_ca;
      win_decide_r                 <= i_decide;
      win_last_r                   <= i_last;
      win_dop_r                    <= i_dop;
      win_bin_r                    <= i_bin;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      win_valid_r <= 1'b0;
    end else begin
      win_valid_r <= i_valid;
    end
  end

  // k-th smallest of the members
  logic [RANK_W-1:0] rank      [WINDOW];
  logic [ LOG_W-1:0] os_level;
  logic [ LOG_W-1:0] cut_level;
  logic [ LOG_W-1:0] cut_ca;

  always_comb begin
    os_level = '0;
    for (int x = 0; x < WINDOW; x++) begin
      rank[x] = '0;
      for (int y = 0; y < WINDOW; y++) begin
        if (y != x) begin
          rank[x] = rank[x] + RANK_W'(before_r[x][y] && member[y]);
        end
      end
      if (member[x] && rank[x] == RANK_W'(i_rank_k - 1'b1)) begin
        os_level = os_level | win_level_r[x];
      end
    end
    cut_level = win_level_r[5'd18-5'(i_guard)];
    cut_ca    = win_ca_r[5'd18-5'(i_guard)];
  end

  logic             os_valid_r;
  logic             os_last_r;
  logic [DOP_W-1:0] os_dop_r;
  logic [BIN_W-1:0] os_bin_r;
  logic [LOG_W-1:0] os_level_r;
  logic [LOG_W-1:0] os_cell_r;
  logic [LOG_W-1:0] os_ca_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      os_valid_r <= 1'b0;
    end else begin
      os_valid_r <= win_valid_r && win_decide_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (win_valid_r) begin
      os_last_r  <= win_last_r;
      os_dop_r   <= win_dop_r;
      os_bin_r   <= win_bin_r;
      os_level_r <= os_level;
      os_cell_r  <= cut_level;
      os_ca_r    <= cut_ca;
    end
  end


  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_valid = os_valid_r;
  assign o_last  = os_last_r;
  assign o_dop   = os_dop_r;
  assign o_bin   = os_bin_r;
  assign o_level = os_level_r;
  assign o_cell  = os_cell_r;
  assign o_ca    = os_ca_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_one_kth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   win_valid_r && win_decide_r |-> i_rank_k >= 5'd1 && i_rank_k <= 5'd24);
`endif

endmodule
