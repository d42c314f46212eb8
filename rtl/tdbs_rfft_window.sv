// =============================================================================
// tdbs_rfft_window.sv : double-banked range window table
// =============================================================================

// A refresh copies the other bank word by word in index order. A word is
// taken when the window read hits the refresh index anyway, or with a read
// of its own in a cycle the source bank is not read.
module tdbs_rfft_window
  import tdbs_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_tbl_wr_valid,
    input  tbl_wr_t                i_tbl_wr,
    input  logic                   i_refresh_valid,
    input  logic                   i_refresh_bank,
    output logic                   o_refresh_busy,
    input  logic                   i_rd_en,
    input  logic                   i_rd_bank,
    input  logic    [   BIN_W-1:0] i_rd_index,
    output logic    [SAMPLE_W-1:0] o_rd_data
);

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned PTR_W = BIN_W + 1;
  localparam logic [PTR_W-1:0] PTR_DONE = PTR_W'(MAX_NR);

  // ===========================================================================
  // Refresh state
  // ===========================================================================
  logic                 busy_r;
  logic                 busy_nxt;
  logic                 dest_r;
  logic                 dest_nxt;
  logic [    PTR_W-1:0] ptr_r;
  logic [    PTR_W-1:0] ptr_nxt;

  logic                 src_read_r;
  logic [    BIN_W-1:0] src_index_r;
  logic                 rd_bank_r;

  logic                 host_write;
  logic                 copy;

  logic [NUM_BANKS-1:0] ram_ren;
  logic [    BIN_W-1:0] ram_raddr   [NUM_BANKS];
  logic [NUM_BANKS-1:0] ram_wen;
  logic [    BIN_W-1:0] ram_waddr   [NUM_BANKS];
  logic [ SAMPLE_W-1:0] ram_wdata   [NUM_BANKS];
  logic [ SAMPLE_W-1:0] ram_rdata   [NUM_BANKS];

  assign host_write = i_tbl_wr_valid && i_tbl_wr.sel == TBL_RWIN;

  // copy when last cycle's source read was the refresh index
  always_comb begin
    copy     = busy_r && src_read_r && {1'b0, src_index_r} == ptr_r
        && !(host_write && i_tbl_wr.bank == dest_r);
    busy_nxt = busy_r;
    dest_nxt = dest_r;
    ptr_nxt = ptr_r;
    if (copy) begin
      ptr_nxt = ptr_r + 1'b1;
      if (ptr_nxt == PTR_DONE) begin
        busy_nxt = 1'b0;
      end
    end
    if (i_refresh_valid) begin
      busy_nxt = 1'b1;
      dest_nxt = i_refresh_bank;
      ptr_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      dest_r <= 1'b0;
      ptr_r  <= '0;
    end else begin
      busy_r <= busy_nxt;
      dest_r <= dest_nxt;
      ptr_r  <= ptr_nxt;
    end
  end

  // ===========================================================================
  // Bank ports
  // ===========================================================================
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_rd_en && i_rd_bank == 1'(b)) begin
        ram_ren[b]   = 1'b1;
        ram_raddr[b] = i_rd_index;
      end else begin
        ram_ren[b]   = busy_nxt && dest_nxt != 1'(b) && ptr_nxt != PTR_DONE;
        ram_raddr[b] = ptr_nxt[BIN_W-1:0];
      end

      if (host_write && i_tbl_wr.bank == 1'(b)) begin
        ram_wen[b]   = 1'b1;
        ram_waddr[b] = i_tbl_wr.index;
        ram_wdata[b] = i_tbl_wr.data[SAMPLE_W-1:0];
      end else begin
        ram_wen[b]   = copy && dest_r == 1'(b);
        ram_waddr[b] = ptr_r[BIN_W-1:0];
        ram_wdata[b] = ram_rdata[1-b];
      end
    end
  end

  // A bank is written only while it is neither the window in use nor the
  // refresh source, so each bank needs one port.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    tdbs_ram_sp #(
        .DEPTH(MAX_NR),
        .WIDTH(SAMPLE_W)
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (ram_wen[b] || ram_ren[b]),
        .i_we   (ram_wen[b]),
        .i_addr (ram_wen[b] ? ram_waddr[b] : ram_raddr[b]),
        .i_wdata(ram_wdata[b]),
        .o_rdata(ram_rdata[b])
    );
  end

  // which word each bank returns next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      src_read_r <= 1'b0;
    end else begin
      src_read_r <= ram_ren[!dest_nxt] && busy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    src_index_r <= ram_raddr[!dest_nxt];
    rd_bank_r   <= i_rd_bank;
  end

  assign o_rd_data      = ram_rdata[rd_bank_r];
  assign o_refresh_busy = busy_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_bank_one_port :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ram_wen & ram_ren) == '0);

  a_no_read_of_dest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   busy_r && i_rd_en |-> i_rd_bank != dest_r);

  a_ptr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ptr_r <= PTR_DONE);

  a_busy_below_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(busy_r && ptr_r == PTR_DONE));
`endif

endmodule
