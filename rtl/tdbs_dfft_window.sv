// =============================================================================
// tdbs_dfft_window.sv : Doppler window banks with refresh
// =============================================================================

module tdbs_dfft_window
  import tdbs_pkg::*;
#(
    parameter  int unsigned DEPTH  = MAX_ND,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_tbl_wr_valid,
    input  tbl_wr_t                  i_tbl_wr,
    input  logic                     i_refresh_valid,
    input  logic                     i_refresh_bank,
    output logic                     o_refresh_busy,
    input  logic                     i_rd_en,
    input  logic                     i_rd_bank,
    input  logic        [ADDR_W-1:0] i_rd_index,
    output logic signed [      15:0] o_coef
);

  // ===========================================================================
  // Bank access
  // ===========================================================================
  logic                     rd_en_r;
  logic        [      15:0] win_rdata      [2];
  logic                     win_wen        [2];
  logic        [ADDR_W-1:0] win_waddr      [2];
  logic        [      15:0] win_wdata      [2];
  logic                     win_ren        [2];
  logic        [ADDR_W-1:0] win_raddr      [2];
  logic signed [      15:0] win_coef;
  logic signed [      15:0] win_hold_r;

  logic                     refresh_busy_r;
  logic                     refresh_bank_r;
  logic        [ADDR_W-1:0] refresh_ptr_r;
  logic                     refresh_done_r;
  logic                     refresh_read;
  logic                     refresh_read_r;
  logic        [ADDR_W-1:0] refresh_addr_r;
  logic                     host_write;

  always_comb begin
    host_write   = i_tbl_wr_valid && i_tbl_wr.sel == TBL_DWIN;
    refresh_read = refresh_busy_r && !refresh_done_r && !(i_rd_en && i_rd_bank != refresh_bank_r);

    for (int b = 0; b < 2; b++) begin
      win_ren[b]   = 1'b0;
      win_raddr[b] = i_rd_index;
      if (i_rd_en && i_rd_bank == 1'(b)) begin
        win_ren[b] = 1'b1;
      end else if (refresh_read && refresh_bank_r != 1'(b)) begin
        win_ren[b]   = 1'b1;
        win_raddr[b] = refresh_ptr_r;
      end

      win_wen[b]   = 1'b0;
      win_waddr[b] = i_tbl_wr.index[ADDR_W-1:0];
      win_wdata[b] = i_tbl_wr.data[15:0];
      if (refresh_read_r && refresh_bank_r == 1'(b)) begin
        win_wen[b]   = 1'b1;
        win_waddr[b] = refresh_addr_r;
        win_wdata[b] = win_rdata[1-b];
      end else if (host_write && i_tbl_wr.bank == 1'(b)) begin
        win_wen[b] = 1'b1;
      end
    end

    win_coef = rd_en_r ? win_rdata[i_rd_bank] : win_hold_r;
  end

  for (genvar b = 0; b < 2; b++) begin : g_window
    tdbs_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(16)
    ) u_bank (
        .i_clk  (i_clk),
        .i_wen  (win_wen[b]),
        .i_waddr(win_waddr[b]),
        .i_wdata(win_wdata[b]),
        .i_ren  (win_ren[b]),
        .i_raddr(win_raddr[b]),
        .o_rdata(win_rdata[b])
    );
  end

  always_ff @(posedge i_clk) begin
    win_hold_r <= win_coef;
  end

  // Refresh copies word by word into the named bank whenever the other
  // bank's read port is free this cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_en_r        <= 1'b0;
      refresh_busy_r <= 1'b0;
      refresh_bank_r <= 1'b0;
      refresh_ptr_r  <= '0;
      refresh_done_r <= 1'b0;
      refresh_read_r <= 1'b0;
      refresh_addr_r <= '0;
    end else begin
      rd_en_r        <= i_rd_en;
      refresh_read_r <= refresh_read;
      if (refresh_read) begin
        refresh_addr_r <= refresh_ptr_r;
        refresh_ptr_r  <= refresh_ptr_r + 1'b1;
        if (&refresh_ptr_r) begin
          refresh_done_r <= 1'b1;
        end
      end
      if (i_refresh_valid) begin
        refresh_busy_r <= 1'b1;
        refresh_bank_r <= i_refresh_bank;
        refresh_ptr_r  <= '0;
        refresh_done_r <= 1'b0;
      end else if (refresh_done_r && !refresh_read_r) begin
        refresh_busy_r <= 1'b0;
        refresh_done_r <= 1'b0;
      end
    end
  end

  assign o_refresh_busy = refresh_busy_r;
  assign o_coef         = win_coef;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_refresh_no_host_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   refresh_read_r |-> !(host_write && i_tbl_wr.bank == refresh_bank_r));
`endif

endmodule
