// =============================================================================
// tdbs_fifo.sv : synchronous flop FIFO
// =============================================================================

module tdbs_fifo #(
    parameter  int unsigned WIDTH = 32,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,
    output logic [CNT_W-1:0] o_count
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [CNT_W-1:0] FULL_COUNT = CNT_W'(DEPTH);

  // ===========================================================================
  // State
  // ===========================================================================
  logic [WIDTH-1:0] mem_r      [DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] count_nxt;
  logic             ready_r;
  logic             valid_r;

  logic             push;
  logic             pop;

  // ===========================================================================
  // Pointers and count
  // ===========================================================================
  always_comb begin
    push       = i_valid && ready_r;
    pop        = valid_r && i_ready;

    wr_ptr_nxt = wr_ptr_r;
    if (push) begin
      wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
    end

    rd_ptr_nxt = rd_ptr_r;
    if (pop) begin
      rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
    end

    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      ready_r  <= 1'b0;
      valid_r  <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
      ready_r  <= count_nxt != FULL_COUNT;
      valid_r  <= count_nxt != '0;
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  assign o_ready = ready_r;
  assign o_valid = valid_r;
  assign o_data  = mem_r[rd_ptr_r];
  assign o_count = count_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("tdbs_fifo: DEPTH must be at least 2");
  end

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r < FULL_COUNT);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);

  // Only when the counter can encode values above DEPTH
  if (2 ** CNT_W - 1 > DEPTH) begin : g_count_bound
    a_count_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT);
  end

  a_valid_matches_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == (count_r != '0));

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
