// =============================================================================
// tdbs_grid_mul_iter.sv : shift-add multiplier, one bit a cycle
// =============================================================================

module tdbs_grid_mul_iter #(
    parameter  int unsigned A_W   = 33,
    parameter  int unsigned B_W   = 25,
    localparam int unsigned P_W   = A_W + B_W,
    localparam int unsigned CNT_W = $clog2(B_W + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_start,
    input  logic signed [A_W-1:0] i_a,
    input  logic        [B_W-1:0] i_b,
    output logic                  o_busy,
    output logic                  o_done,
    output logic signed [P_W-1:0] o_product
);

  // ===========================================================================
  // Control
  // ===========================================================================
  logic             busy_r;
  logic             busy_nxt;
  logic             done_r;
  logic             done_nxt;
  logic [CNT_W-1:0] count_r;
  logic [CNT_W-1:0] count_nxt;

  always_comb begin
    busy_nxt  = busy_r;
    done_nxt  = 1'b0;
    count_nxt = count_r;

    if (i_start) begin
      busy_nxt  = 1'b1;
      count_nxt = CNT_W'(B_W);
    end else if (busy_r) begin
      count_nxt = count_r - 1'b1;
      if (count_r == CNT_W'(1)) begin
        busy_nxt = 1'b0;
        done_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      count_r <= '0;
    end else begin
      busy_r  <= busy_nxt;
      done_r  <= done_nxt;
      count_r <= count_nxt;
    end
  end

  // ===========================================================================
  // Datapath
  // ===========================================================================
  logic signed [P_W-1:0] addend_r;
  logic signed [P_W-1:0] addend_nxt;
  logic        [B_W-1:0] bits_r;
  logic        [B_W-1:0] bits_nxt;
  logic signed [P_W-1:0] acc_r;
  logic signed [P_W-1:0] acc_nxt;

  always_comb begin
    addend_nxt = addend_r;
    bits_nxt   = bits_r;
    acc_nxt    = acc_r;

    if (i_start) begin
      addend_nxt = P_W'(i_a);
      bits_nxt   = i_b;
      acc_nxt    = '0;
    end else if (busy_r) begin
      if (bits_r[0]) begin
        acc_nxt = acc_r + addend_r;
      end
      addend_nxt = addend_r <<< 1;
      bits_nxt   = bits_r >> 1;
    end
  end

  always_ff @(posedge i_clk) begin
    addend_r <= addend_nxt;
    bits_r   <= bits_nxt;
    acc_r    <= acc_nxt;
  end

  assign o_busy    = busy_r;
  assign o_done    = done_r;
  assign o_product = acc_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_start_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);

  a_done_after_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##(B_W+1) o_done);
`endif

endmodule
