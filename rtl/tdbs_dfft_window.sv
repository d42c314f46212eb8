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
  // Both banks share one array with the bank in the top address bit, so they
  // map to a register file. Its single read port serves the FFT first, and the
  // refresh copies a word in any cycle the FFT leaves free.
  localparam int unsigned ARRAY_DEPTH = 2 * DEPTH;
  localparam int unsigned ARRAY_ADDR_W = ADDR_W + 1;

  logic                           rd_en_r;
  logic                           win_wen;
  logic        [ARRAY_ADDR_W-1:0] win_waddr;
  logic        [            15:0] win_wdata;
  logic                           win_ren;
  logic        [ARRAY_ADDR_W-1:0] win_raddr;
  logic        [            15:0] win_rdata;
  logic signed [            15:0] win_coef;
  logic signed [            15:0] win_hold_r;

  logic                           refresh_busy_r;
  logic                           refresh_bank_r;
  logic        [      ADDR_W-1:0] refresh_ptr_r;
  logic                           refresh_done_r;
  logic                           refresh_read;
  logic                           refresh_read_r;
  logic        [      ADDR_W-1:0] refresh_addr_r;
  logic                           host_write;

  always_comb begin
    host_write   = i_tbl_wr_valid && i_tbl_wr.sel == TBL_DWIN;
    refresh_read = refresh_busy_r && !refresh_done_r && !i_rd_en;

    win_ren      = i_rd_en || refresh_read;
    win_raddr    = i_rd_en ? {i_rd_bank, i_rd_index} : {!refresh_bank_r, refresh_ptr_r};

    win_wen      = refresh_read_r || host_write;
    win_waddr    = {i_tbl_wr.bank, i_tbl_wr.index[ADDR_W-1:0]};
    win_wdata    = i_tbl_wr.data[15:0];
    if (refresh_read_r) begin
      win_waddr = {refresh_bank_r, refresh_addr_r};
      win_wdata = win_rdata;
    end

    win_coef = rd_en_r ? win_rdata : win_hold_r;
  end

  tdbs_ram_1r1w #(
      .DEPTH(ARRAY_DEPTH),
      .WIDTH(16)
  ) u_banks (
      .i_clk  (i_clk),
      .i_wen  (win_wen),
      .i_waddr(win_waddr),
      .i_wdata(win_wdata),
      .i_ren  (win_ren),
      .i_raddr(win_raddr),
      .o_rdata(win_rdata)
  );

  always_ff @(posedge i_clk) begin
    win_hold_r <= win_coef;
  end

  // Refresh copies word by word into the named bank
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
  // Table writes are refused during a refresh, so the shared write port is
  // never contended
  a_refresh_no_host_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) refresh_read_r |-> !host_write);

  a_refresh_not_read_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   refresh_busy_r && i_rd_en |-> i_rd_bank != refresh_bank_r);
`endif

endmodule
