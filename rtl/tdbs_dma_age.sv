// =============================================================================
// tdbs_dma_age.sv : burst response time-out by slot scan and on response
// =============================================================================

module tdbs_dma_age
  import tdbs_pkg::*;
#(
    parameter  int NUM_IDS = 6,
    localparam int SLOTS   = MAX_OUTSTANDING,
    localparam int SLOT_W  = $clog2(SLOTS),
    localparam int ORDER_W = SLOT_W + 1,
    localparam int INDEX_W = $clog2(NUM_IDS),
    localparam int AGE_W   = 25
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_soft_reset,
    input  logic                i_addr_take,
    input  logic [AXI_ID_W-1:0] i_addr_id,
    input  logic                i_resp_take,
    input  logic [AXI_ID_W-1:0] i_resp_id,
    input  logic [   AGE_W-1:0] i_now,
    input  logic [        23:0] i_timeout,
    output logic                o_expired
);

  // ===========================================================================
  // State
  // ===========================================================================
  logic [   SLOTS-1:0] busy_r;
  logic [   SLOTS-1:0] busy_nxt;
  logic [AXI_ID_W-1:0] slot_id_r    [  SLOTS];
  logic [ ORDER_W-1:0] slot_order_r [  SLOTS];
  logic [   AGE_W-1:0] slot_stamp_r [  SLOTS];
  logic [ ORDER_W-1:0] issued_r     [NUM_IDS];
  logic [ ORDER_W-1:0] answered_r   [NUM_IDS];

  logic [  SLOT_W-1:0] scan_r;
  logic                scan_busy_r;
  logic [   AGE_W-1:0] scan_stamp_r;
  logic [   AGE_W-1:0] threshold_r;
  logic                enabled_r;
  logic                expired_r;

  // ===========================================================================
  // Slot allocation and release
  // ===========================================================================
  logic [  SLOT_W-1:0] free_slot;
  logic                free_any;
  logic [ ORDER_W-1:0] resp_order;
  logic [   SLOTS-1:0] resp_match;
  logic                addr_known;
  logic                resp_known;

  logic [ INDEX_W-1:0] addr_index;
  logic [ INDEX_W-1:0] resp_index;

  assign addr_known = int'(i_addr_id) < NUM_IDS;
  assign resp_known = int'(i_resp_id) < NUM_IDS;
  assign addr_index = i_addr_id[INDEX_W-1:0];
  assign resp_index = i_resp_id[INDEX_W-1:0];

  always_comb begin
    free_slot = '0;
    free_any  = 1'b0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!busy_r[s]) begin
        free_slot = SLOT_W'(s);
        free_any  = 1'b1;
      end
    end
  end

  // Responses within one ID return in address order, so the burst answered
  // is the one whose order number equals the ID's answered count.
  always_comb begin
    resp_order = resp_known ? answered_r[resp_index] : '0;
    for (int s = 0; s < SLOTS; s++) begin
      resp_match[s] = busy_r[s] && (slot_id_r[s] == i_resp_id) && (slot_order_r[s] == resp_order);
    end

    busy_nxt = busy_r;
    if (i_resp_take) busy_nxt = busy_nxt & ~resp_match;
    if (i_addr_take && free_any) busy_nxt[free_slot] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      for (int i = 0; i < NUM_IDS; i++) begin
        issued_r[i]   <= '0;
        answered_r[i] <= '0;
      end
    end else begin
      busy_r <= busy_nxt;
      if (i_addr_take && addr_known) issued_r[addr_index] <= issued_r[addr_index] + 1'b1;
      if (i_resp_take && resp_known) answered_r[resp_index] <= answered_r[resp_index] + 1'b1;
    end
  end

  // Slot payloads need no reset: only busy slots are read
  always_ff @(posedge i_clk) begin
    if (i_addr_take) begin
      slot_id_r[free_slot]    <= i_addr_id;
      slot_order_r[free_slot] <= addr_known ? issued_r[addr_index] : '0;
      slot_stamp_r[free_slot] <= i_now;
    end
  end

  // ===========================================================================
  // Answered bursts
  // ===========================================================================
  // A response clears its slot before the scan reaches it, so the answered
  // burst's own age is checked too. The matched slot is registered first and
  // its stamp read a cycle later, before any new burst can take the slot. The
  // age is taken two cycles after the response, hence FATAL_TIMEOUT + 3.
  // A response drained by a soft reset is not timed, because its late FATAL
  // would land after the drain has ended and ctl has stopped masking it.
  logic [SLOTS-1:0] resp_hit_r;
  logic             resp_valid_r;
  logic [AGE_W-1:0] resp_stamp;
  logic [AGE_W-1:0] resp_stamp_r;
  logic [AGE_W-1:0] resp_threshold_r;
  logic [AGE_W-1:0] resp_age;
  logic             resp_late;

  always_comb begin
    resp_stamp = '0;
    for (int s = 0; s < SLOTS; s++) begin
      resp_stamp |= resp_hit_r[s] ? slot_stamp_r[s] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_hit_r   <= '0;
      resp_valid_r <= 1'b0;
    end else begin
      resp_hit_r   <= (i_resp_take && !i_soft_reset) ? resp_match : '0;
      resp_valid_r <= resp_hit_r != '0;
    end
  end

  always_ff @(posedge i_clk) begin
    resp_stamp_r     <= resp_stamp;
    resp_threshold_r <= AGE_W'(i_timeout) + AGE_W'(3);
  end

  assign resp_age  = i_now - resp_stamp_r;
  assign resp_late = resp_valid_r && (resp_age >= resp_threshold_r);

  // ===========================================================================
  // Scan
  // ===========================================================================
  // One slot is checked a cycle, so a late burst is seen within SLOTS cycles.
  // The snapshot of cycle t holds responses up to t - 1 and is compared in
  // t + 1, hence the threshold of FATAL_TIMEOUT + 2.
  logic [AGE_W-1:0] age;

  assign age = i_now - scan_stamp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_r      <= '0;
      scan_busy_r <= 1'b0;
      enabled_r   <= 1'b0;
      expired_r   <= 1'b0;
    end else begin
      scan_r      <= scan_r + 1'b1;
      scan_busy_r <= busy_r[scan_r] && !i_soft_reset;
      enabled_r   <= i_timeout != '0;
      expired_r   <= enabled_r && ((scan_busy_r && (age >= threshold_r)) || resp_late);
    end
  end

  always_ff @(posedge i_clk) begin
    scan_stamp_r <= slot_stamp_r[scan_r];
    threshold_r  <= AGE_W'(i_timeout) + AGE_W'(2);
  end

  assign o_expired = expired_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_addr_take |-> free_any);
  a_addr_id_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_addr_take |-> addr_known);
  a_resp_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_resp_take |-> $onehot(resp_match));
`endif

endmodule
