// =============================================================================
// tdbs_cube_rob.sv : cube read reorder buffer and slot ownership
// =============================================================================

module tdbs_cube_rob
  import tdbs_pkg::*;
#(
    parameter  int unsigned SLOTS  = MAX_OUTSTANDING,
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned CNT_W  = $clog2(BURST_BEATS + 1)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_alloc,
    output logic                               o_alloc_ok,
    output logic   [    SLOT_W-1:0]            o_alloc_slot,
    input  logic                               i_r_valid,
    input  dma_r_t                             i_r,
    input  logic   [     SLOTS-1:0]            i_release,
    input  logic                               i_release_all,
    input  logic                               i_rd_en,
    input  logic   [    SLOT_W-1:0]            i_rd_slot,
    input  logic   [BEAT_LEN_W-1:0]            i_rd_beat,
    output logic   [AXI_DATA_W-1:0]            o_rd_data,
    output logic   [     SLOTS-1:0][CNT_W-1:0] o_arrived,
    output logic                               o_pending,
    output logic                               o_busy
);

  localparam logic [CNT_W-1:0] FULL = CNT_W'(BURST_BEATS);

  // ===========================================================================
  // Slot state
  // ===========================================================================
  logic [ SLOTS-1:0]            busy_r;
  logic [ SLOTS-1:0]            busy_nxt;
  logic [ SLOTS-1:0]            released_r;
  logic [ SLOTS-1:0]            released_nxt;
  logic [ SLOTS-1:0][CNT_W-1:0] count_r;
  logic [ SLOTS-1:0][CNT_W-1:0] count_nxt;

  logic [SLOT_W-1:0]            r_slot;
  logic [ SLOTS-1:0]            complete;

  always_comb begin
    o_alloc_ok   = 1'b0;
    o_alloc_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!busy_r[s]) begin
        o_alloc_ok   = 1'b1;
        o_alloc_slot = SLOT_W'(s);
      end
    end
  end

  always_comb begin
    r_slot       = i_r.slot[SLOT_W-1:0];
    busy_nxt     = busy_r;
    released_nxt = released_r;
    count_nxt    = count_r;

    // arrivals
    if (i_r_valid) begin
      count_nxt[r_slot] = count_r[r_slot] + 1'b1;
    end

    // consumer done with the slot
    released_nxt = released_r | i_release;
    if (i_release_all) begin
      released_nxt = released_nxt | busy_r;
    end

    // A slot is reused only after all its beats have returned
    for (int s = 0; s < SLOTS; s++) begin
      complete[s] = count_r[s] == FULL;
      if (busy_r[s] && released_r[s] && complete[s]) begin
        busy_nxt[s] = 1'b0;
      end
    end

    if (i_alloc && o_alloc_ok) begin
      busy_nxt[o_alloc_slot]     = 1'b1;
      released_nxt[o_alloc_slot] = 1'b0;
      count_nxt[o_alloc_slot]    = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= '0;
      released_r <= '0;
      count_r    <= '0;
    end else begin
      busy_r     <= busy_nxt;
      released_r <= released_nxt;
      count_r    <= count_nxt;
    end
  end

  assign o_arrived = count_r;
  assign o_pending = |(busy_r & ~complete);
  assign o_busy    = |busy_r;

  // ===========================================================================
  // Beat store
  // ===========================================================================
  logic [SLOT_W+BEAT_LEN_W-1:0] waddr;
  logic [SLOT_W+BEAT_LEN_W-1:0] raddr;

  assign waddr = {r_slot, count_r[r_slot][BEAT_LEN_W-1:0]};
  assign raddr = {i_rd_slot, i_rd_beat};

  tdbs_ram_1r1w #(
      .DEPTH(SLOTS * BURST_BEATS),
      .WIDTH(AXI_DATA_W)
  ) u_store (
      .i_clk  (i_clk),
      .i_wen  (i_r_valid),
      .i_waddr(waddr),
      .i_wdata(i_r.data),
      .i_ren  (i_rd_en),
      .i_raddr(raddr),
      .o_rdata(o_rd_data)
  );

  // The ID field is wider than the slot number, and errors are counted by the reader
  logic unused_r;
  assign unused_r = ^{i_r.slot, i_r.err};

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_alloc && o_alloc_ok |-> !busy_r[o_alloc_slot]);

  a_alloc_only_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_alloc_ok);

  a_beat_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> busy_r[r_slot]);

  a_beat_not_beyond_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> count_r[r_slot] < FULL);

  a_last_matches_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_r_valid |-> i_r.last == (count_r[r_slot] == FULL - 1'b1));

  a_release_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_release & ~busy_r) == '0);

  a_read_arrived :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_rd_en |-> busy_r[i_rd_slot] &&
                   count_r[i_rd_slot] > CNT_W'(i_rd_beat));

  // A slot is free again only with its release and all sixteen beats in
  a_free_when_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (busy_r & ~busy_nxt & ~(released_r & complete)) == '0);

`endif

endmodule
