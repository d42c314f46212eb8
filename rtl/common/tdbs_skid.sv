// =============================================================================
// tdbs_skid.sv : two-entry skid buffer with registered ready
// =============================================================================

module tdbs_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  // ===========================================================================
  // State
  // ===========================================================================
  logic             ready_r;
  logic             ready_nxt;
  logic             out_valid_r;
  logic             out_valid_nxt;
  logic [WIDTH-1:0] out_data_r;
  logic [WIDTH-1:0] out_data_nxt;
  logic             skid_valid_r;
  logic             skid_valid_nxt;
  logic [WIDTH-1:0] skid_data_r;
  logic [WIDTH-1:0] skid_data_nxt;

  logic             accept;
  logic             drain;

  // ===========================================================================
  // Next state
  // ===========================================================================
  always_comb begin
    accept         = i_valid && ready_r;
    drain          = out_valid_r && i_ready;

    out_valid_nxt  = out_valid_r;
    out_data_nxt   = out_data_r;
    skid_valid_nxt = skid_valid_r;
    skid_data_nxt  = skid_data_r;

    if (skid_valid_r) begin
      // refill output from skid
      if (drain) begin
        out_data_nxt   = skid_data_r;
        skid_valid_nxt = 1'b0;
      end
    end else if (!out_valid_r || drain) begin
      // output register free
      out_valid_nxt = accept;
      if (accept) begin
        out_data_nxt = i_data;
      end
    end else if (accept) begin
      // output stalled, park input
      skid_valid_nxt = 1'b1;
      skid_data_nxt  = i_data;
    end

    ready_nxt = !skid_valid_nxt;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r      <= 1'b0;
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      ready_r      <= ready_nxt;
      out_valid_r  <= out_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_data_r  <= out_data_nxt;
    skid_data_r <= skid_data_nxt;
  end

  assign o_ready = ready_r;
  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_skid_only_when_out_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> out_valid_r);

  a_no_ready_with_skid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> !ready_r);

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  a_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && !o_ready |=> i_valid && $stable(
      i_data
  ));
`endif

endmodule
