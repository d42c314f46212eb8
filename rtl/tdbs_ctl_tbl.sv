// =============================================================================
// tdbs_ctl_tbl.sv : table bank selection and refresh
// =============================================================================

module tdbs_ctl_tbl
  import tdbs_pkg::*;
#(
    localparam int NUM_TBL = 3
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_tbl_wr_valid,
    input  tbl_sel_e               i_tbl_wr_sel,
    input  logic                   i_swap,
    input  ctx_t     [NUM_CTX-1:0] i_ctx,
    input  logic                   i_soft_active,
    input  logic     [NUM_TBL-1:0] i_refresh_busy,
    output logic     [NUM_TBL-1:0] o_active,
    output logic     [NUM_TBL-1:0] o_written,
    output logic     [NUM_TBL-1:0] o_staging,
    output logic     [NUM_TBL-1:0] o_refuse,
    output logic                   o_commit_hold,
    output logic                   o_busy,
    output logic     [NUM_TBL-1:0] o_refresh_valid,
    output logic     [NUM_TBL-1:0] o_refresh_bank
);

  // ===========================================================================
  // State
  // ===========================================================================
  logic [NUM_TBL-1:0] active_r;
  logic [NUM_TBL-1:0] active_nxt;
  logic [NUM_TBL-1:0] written_r;
  logic [NUM_TBL-1:0] written_nxt;
  logic [NUM_TBL-1:0] pending_r;
  logic [NUM_TBL-1:0] pending_nxt;
  logic [NUM_TBL-1:0] issue_r;
  logic [NUM_TBL-1:0] issue_nxt;
  logic [NUM_TBL-1:0] guard_r;

  logic [NUM_TBL-1:0] staging;
  logic [NUM_TBL-1:0] referenced;
  logic [NUM_TBL-1:0] refreshing;

  // ===========================================================================
  // Bank references of live frames
  // ===========================================================================
  always_comb begin
    staging    = ~active_r;
    referenced = '0;
    for (int i = 0; i < NUM_CTX; i++) begin
      if (i_ctx[i].valid) begin
        if (i_ctx[i].rwin_bank == staging[TBL_RWIN]) referenced[TBL_RWIN] = 1'b1;
        if (i_ctx[i].dwin_bank == staging[TBL_DWIN]) referenced[TBL_DWIN] = 1'b1;
        if (i_ctx[i].cal_bank == staging[TBL_CAL]) referenced[TBL_CAL] = 1'b1;
      end
    end
    refreshing = pending_r | issue_r | guard_r | i_refresh_busy;
  end

  // ===========================================================================
  // Swap, written flags and refresh
  // ===========================================================================
  always_comb begin
    active_nxt  = active_r;
    written_nxt = written_r;
    pending_nxt = pending_r;
    issue_nxt   = '0;

    for (int t = 0; t < NUM_TBL; t++) begin
      if (i_tbl_wr_valid && (int'(i_tbl_wr_sel) == t)) written_nxt[t] = 1'b1;

      // Refresh the old bank once no live frame reads it
      if (pending_r[t] && !referenced[t] && !guard_r[t] && !i_refresh_busy[t] &&
          !i_soft_active) begin
        pending_nxt[t] = 1'b0;
        issue_nxt[t]   = 1'b1;
      end

      if (i_swap && written_r[t]) begin
        active_nxt[t]  = !active_r[t];
        written_nxt[t] = 1'b0;
        pending_nxt[t] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= '0;
      written_r <= '0;
      pending_r <= '0;
      issue_r   <= '0;
      guard_r   <= '0;
    end else begin
      active_r  <= active_nxt;
      written_r <= written_nxt;
      pending_r <= pending_nxt;
      issue_r   <= issue_nxt;
      guard_r   <= issue_r;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign o_active        = active_r;
  assign o_written       = written_r;
  assign o_staging       = staging;
  assign o_refuse        = referenced | refreshing;
  assign o_commit_hold   = |(written_r & (referenced | refreshing));
  assign o_busy          = |(referenced | refreshing);
  assign o_refresh_valid = issue_r;
  assign o_refresh_bank  = staging;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  // A written staging bank is never referenced, so a swap never reuses one
  a_written_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(written_r & referenced)));
  a_write_not_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tbl_wr_valid |-> !pending_r[i_tbl_wr_sel] && !issue_r[i_tbl_wr_sel]);
  a_refresh_unreferenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(issue_r & referenced)));
`endif

endmodule
