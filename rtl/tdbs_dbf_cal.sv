// =============================================================================
// tdbs_dbf_cal.sv : double-banked calibration table
// =============================================================================

module tdbs_dbf_cal
  import tdbs_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_tbl_wr_valid,
    input  tbl_wr_t              i_tbl_wr,
    input  logic                 i_refresh_valid,
    input  logic                 i_refresh_bank,
    output logic                 o_refresh_busy,
    input  logic                 i_rd_bank,
    input  logic    [  CH_W-1:0] i_rd_index,
    output logic    [CPLX_W-1:0] o_rd_word
);

  localparam int BANKS = 2;

  // ===========================================================================
  // State
  // ===========================================================================
  logic [CPLX_W-1:0] table_r        [BANKS][MAX_CH];
  logic              refresh_r;
  logic              refresh_bank_r;
  logic              host_write;
  logic              unused_wr;

  assign host_write = i_tbl_wr_valid && i_tbl_wr.sel == TBL_CAL && i_tbl_wr.index < 9'(MAX_CH);
  assign unused_wr  = ^i_tbl_wr.index[8:CH_W];

  // ===========================================================================
  // Refresh request
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refresh_r      <= 1'b0;
      refresh_bank_r <= 1'b0;
    end else begin
      refresh_r <= i_refresh_valid;
      if (i_refresh_valid) begin
        refresh_bank_r <= i_refresh_bank;
      end
    end
  end

  // ===========================================================================
  // Table words
  // ===========================================================================
  // The refresh copies all twelve words in one cycle, so it is one cycle busy.
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int index = 0; index < MAX_CH; index++) begin
        if (refresh_r && refresh_bank_r == 1'(bank)) begin
          table_r[bank][index] <= table_r[1-bank][index];
        end else if (host_write && i_tbl_wr.bank == 1'(bank) &&
                     i_tbl_wr.index[CH_W-1:0] == CH_W'(index)) begin
          table_r[bank][index] <= i_tbl_wr.data;
        end
      end
    end
  end

  assign o_refresh_busy = refresh_r;
  assign o_rd_word      = table_r[i_rd_bank][i_rd_index];

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_no_write_during_refresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   refresh_r |-> !(host_write && i_tbl_wr.bank == refresh_bank_r));
`endif

endmodule
