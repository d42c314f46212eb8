// =============================================================================
// tdbs_fifo_ram.sv : synchronous FIFO in a 1R1W RAM
// =============================================================================

// The RAM read takes a cycle, so a three-entry flop queue sits behind it.
// A read is issued only while the queue plus the read in flight leaves room,
// which keeps one beat a cycle with no path from i_ready into the RAM.
module tdbs_fifo_ram #(
    parameter  int unsigned WIDTH = 32,
    parameter  int unsigned DEPTH = 512,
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

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned PREFETCH_DEPTH = 3;
  localparam int unsigned PREFETCH_CNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam logic [PREFETCH_CNT_W:0] PREFETCH_LIMIT = (PREFETCH_CNT_W + 1)'(PREFETCH_DEPTH);
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);
  localparam logic [CNT_W-1:0] FULL_COUNT = CNT_W'(DEPTH);

  // ===========================================================================
  // State
  // ===========================================================================
  logic [        ADDR_W-1:0] wr_addr_r;
  logic [        ADDR_W-1:0] wr_addr_nxt;
  logic [        ADDR_W-1:0] rd_addr_r;
  logic [        ADDR_W-1:0] rd_addr_nxt;
  logic [         CNT_W-1:0] count_r;
  logic [         CNT_W-1:0] count_nxt;
  logic [         CNT_W-1:0] ram_count_r;
  logic [         CNT_W-1:0] ram_count_nxt;
  logic                      ready_r;
  logic                      in_flight_r;

  logic                      push;
  logic                      pop;
  logic                      ram_read;
  logic [         WIDTH-1:0] ram_rdata;
  logic                      prefetch_ready;
  logic [PREFETCH_CNT_W-1:0] prefetch_count;
  logic [  PREFETCH_CNT_W:0] prefetch_used;

  // ===========================================================================
  // Control
  // ===========================================================================
  always_comb begin
    push          = i_valid && ready_r;
    pop           = o_valid && i_ready;
    prefetch_used = {1'b0, prefetch_count} + {{PREFETCH_CNT_W{1'b0}}, in_flight_r};
    ram_read      = ram_count_r != '0 && prefetch_used < PREFETCH_LIMIT;

    wr_addr_nxt   = wr_addr_r;
    if (push) begin
      wr_addr_nxt = (wr_addr_r == LAST_ADDR) ? '0 : wr_addr_r + 1'b1;
    end

    rd_addr_nxt = rd_addr_r;
    if (ram_read) begin
      rd_addr_nxt = (rd_addr_r == LAST_ADDR) ? '0 : rd_addr_r + 1'b1;
    end

    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end

    ram_count_nxt = ram_count_r;
    if (push && !ram_read) begin
      ram_count_nxt = ram_count_r + 1'b1;
    end else if (ram_read && !push) begin
      ram_count_nxt = ram_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r   <= '0;
      rd_addr_r   <= '0;
      count_r     <= '0;
      ram_count_r <= '0;
      ready_r     <= 1'b0;
      in_flight_r <= 1'b0;
    end else begin
      wr_addr_r   <= wr_addr_nxt;
      rd_addr_r   <= rd_addr_nxt;
      count_r     <= count_nxt;
      ram_count_r <= ram_count_nxt;
      ready_r     <= count_nxt != FULL_COUNT;
      in_flight_r <= ram_read;
    end
  end

  assign o_ready = ready_r;
  assign o_count = count_r;

  // ===========================================================================
  // Storage
  // ===========================================================================
  tdbs_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_wen  (push),
      .i_waddr(wr_addr_r),
      .i_wdata(i_data),
      .i_ren  (ram_read),
      .i_raddr(rd_addr_r),
      .o_rdata(ram_rdata)
  );

  // ===========================================================================
  // Prefetch queue
  // ===========================================================================
  tdbs_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_flight_r),
      .o_ready(prefetch_ready),
      .i_data (ram_rdata),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data),
      .o_count(prefetch_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> count_r < FULL_COUNT);

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> count_r != '0);

  a_ram_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_count_r <= count_r);

  a_prefetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_flight_r |-> prefetch_ready);

  a_count_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   count_r == ram_count_r + CNT_W'(in_flight_r) + CNT_W'(prefetch_count));

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
