// =============================================================================
// tdbs_ego_mul.sv : signed shift-add multiplier, one bit a cycle
// =============================================================================

// o_product = i_a * i_b, negated when i_neg is set. i_b is a magnitude.
module tdbs_ego_mul #(
    parameter  int unsigned A_W   = 33,
    parameter  int unsigned B_W   = 25,
    localparam int unsigned P_W   = A_W + B_W,
    localparam int unsigned CNT_W = $clog2(B_W + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_flush,
    input  logic                  i_start,
    input  logic signed [A_W-1:0] i_a,
    input  logic        [B_W-1:0] i_b,
    input  logic                  i_neg,
    output logic                  o_busy,
    output logic                  o_done,
    output logic signed [P_W-1:0] o_product
);

  // ===========================================================================
  // Control
  // ===========================================================================
  logic             busy_r;
  logic             done_r;
  logic [CNT_W-1:0] count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      count_r <= '0;
    end else if (i_flush) begin
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
      count_r <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_start) begin
        busy_r  <= 1'b1;
        count_r <= CNT_W'(B_W);
      end else if (busy_r) begin
        count_r <= count_r - 1'b1;
        if (count_r == CNT_W'(1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Datapath
  // ===========================================================================
  logic signed [P_W-1:0] addend_r;
  logic        [B_W-1:0] bits_r;
  logic signed [P_W-1:0] acc_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      addend_r <= i_neg ? -P_W'(i_a) : P_W'(i_a);
      bits_r   <= i_b;
      acc_r    <= '0;
    end else if (busy_r) begin
      if (bits_r[0]) begin
        acc_r <= acc_r + addend_r;
      end
      addend_r <= addend_r <<< 1;
      bits_r   <= bits_r >> 1;
    end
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
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start && !i_flush ##1 !i_flush [* B_W] |=> o_done);
`endif

endmodule
