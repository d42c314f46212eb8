// =============================================================================
// tdbs_dma_out.sv : image, grid and target-list writers
// =============================================================================

module tdbs_dma_out
  import tdbs_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_flush,
    // Claimed descriptor contents
    input  logic                        i_desc_wr_valid,
    input  logic       [     TAG_W-1:0] i_desc_wr_tag,
    input  logic       [AXI_ADDR_W-1:0] i_desc_img,
    input  logic       [AXI_ADDR_W-1:0] i_desc_grid,
    input  logic       [AXI_ADDR_W-1:0] i_desc_list,
    input  logic       [LIST_CAP_W-1:0] i_desc_cap,
    // Output streams
    input  logic                        i_img_valid,
    output logic                        o_img_ready,
    // Rows arrive in order, so the row field is not needed
    // verilator lint_off UNUSEDSIGNAL
    input  img_beat_t                   i_img,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        i_grid_valid,
    output logic                        o_grid_ready,
    // Rows arrive in order, so the row field is not needed
    // verilator lint_off UNUSEDSIGNAL
    input  grid_beat_t                  i_grid,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                        i_list_valid,
    output logic                        o_list_ready,
    input  list_beat_t                  i_list,
    // Write clients: image, grid, list
    output logic       [           2:0] o_aw_valid,
    input  logic       [           2:0] i_aw_ready,
    output dma_aw_t    [           2:0] o_aw,
    output logic       [           2:0] o_w_valid,
    input  logic       [           2:0] i_w_ready,
    output dma_w_t     [           2:0] o_w,
    input  logic       [           2:0] i_b_valid,
    // SLVERR and DECERR both count as errors
    // verilator lint_off UNUSEDSIGNAL
    input  logic       [           1:0] i_b_resp,
    // verilator lint_on UNUSEDSIGNAL
    // Frame completion
    output logic                        o_out_done_valid,
    output logic       [     TAG_W-1:0] o_out_done_tag,
    output logic                        o_out_done_err,
    output logic       [LIST_CAP_W-1:0] o_list_count,
    output logic       [          15:0] o_list_over,
    output logic                        o_idle
);

  localparam int C_IMG = 0;
  localparam int C_GRID = 1;
  localparam int C_LIST = 2;
  localparam int IMG_DATA_BEATS = IMG_PIXELS / 8;
  localparam int CNT_W = $clog2(MAX_OUTSTANDING + 1);

  // ===========================================================================
  // Descriptor table, one entry per frame tag
  // ===========================================================================
  logic [NUM_CTX-1:0][AXI_ADDR_W-1:0] img_base_r;
  logic [NUM_CTX-1:0][AXI_ADDR_W-1:0] grid_base_r;
  logic [NUM_CTX-1:0][AXI_ADDR_W-1:0] list_base_r;
  logic [NUM_CTX-1:0][LIST_CAP_W-1:0] list_cap_r;

  always_ff @(posedge i_clk) begin
    if (i_desc_wr_valid) begin
      img_base_r[i_desc_wr_tag]  <= i_desc_img;
      grid_base_r[i_desc_wr_tag] <= i_desc_grid;
      list_base_r[i_desc_wr_tag] <= i_desc_list;
      list_cap_r[i_desc_wr_tag]  <= i_desc_cap;
    end
  end

  // ===========================================================================
  // Held flush
  // ===========================================================================
  // A flush is held until all three writers are idle, so a burst open at a
  // short flush is still filled and sent before the next frame's first beat.
  // In cycles of the input flush the writers discard what the skids offer,
  // because the skids clear there. While only the held flush is high they take
  // nothing, and the skids keep the next frame's beats.
  logic flush_held_r;
  logic flush;
  logic drained;

  assign flush = i_flush || flush_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) flush_held_r <= 1'b0;
    else flush_held_r <= flush && !drained;
  end

  // ===========================================================================
  // Frame state
  // ===========================================================================
  logic                        open_r;
  logic [TAG_W-1:0]            tag_r;
  logic                        img_end_r;
  logic                        grid_end_r;
  logic                        list_end_r;
  logic                        err_r;
  logic [      2:0]            wbuf_empty;
  logic [      2:0][CNT_W-1:0] pending_r;
  logic                        all_ended;
  logic                        done;
  logic                        first_beat;
  logic [TAG_W-1:0]            first_tag;

  assign first_beat = !open_r && !flush && (i_img_valid || i_grid_valid || i_list_valid);
  assign first_tag  = i_img_valid ? i_img.tag : (i_grid_valid ? i_grid.tag : i_list.tag);
  assign all_ended  = img_end_r && grid_end_r && list_end_r;
  assign drained    = (&wbuf_empty) && (pending_r == '0);
  assign done       = open_r && all_ended && drained && !flush;

  // ===========================================================================
  // Image writer
  // ===========================================================================
  logic                  img_push_valid;
  logic                  img_push_ready;
  logic [AXI_ADDR_W-1:0] img_row_addr_r;
  logic [AXI_ADDR_W-1:0] img_row_addr;
  logic [           6:0] img_beat_r;
  logic                  img_fill;
  logic                  img_last_row_r;
  logic                  img_push_last_beat;

  assign img_fill = (img_beat_r >= 7'(IMG_DATA_BEATS));
  assign img_row_addr = open_r ? img_row_addr_r : img_base_r[first_tag];
  assign img_push_valid = !flush && !img_end_r && (img_fill || i_img_valid);
  assign o_img_ready = i_flush || (!flush_held_r && !img_end_r && !img_fill && img_push_ready);
  assign img_push_last_beat = img_push_valid && img_push_ready &&
                              (img_beat_r == 7'(IMG_ROW_BEATS - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush || done) begin
      img_beat_r     <= '0;
      img_last_row_r <= 1'b0;
    end else if (img_push_valid && img_push_ready) begin
      img_beat_r <= img_push_last_beat ? '0 : img_beat_r + 1'b1;
      if (!img_fill && i_img.last) img_last_row_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_beat) img_row_addr_r <= img_base_r[first_tag];
    if (img_push_last_beat) img_row_addr_r <= img_row_addr + AXI_ADDR_W'(IMG_ROW_PITCH);
  end

  tdbs_dma_wbuf u_img_buf (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (flush),
      .i_valid   (img_push_valid),
      .o_ready   (img_push_ready),
      .i_addr    (img_row_addr + AXI_ADDR_W'({img_beat_r[6:4], 8'd0})),
      .i_data    (img_fill ? '0 : i_img.data),
      .i_strb    ('1),
      .i_last    (img_beat_r[3:0] == 4'hF),
      .o_aw_valid(o_aw_valid[C_IMG]),
      .i_aw_ready(i_aw_ready[C_IMG]),
      .o_aw      (o_aw[C_IMG]),
      .o_w_valid (o_w_valid[C_IMG]),
      .i_w_ready (i_w_ready[C_IMG]),
      .o_w       (o_w[C_IMG]),
      .o_empty   (wbuf_empty[C_IMG])
  );

  // ===========================================================================
  // Grid writer
  // ===========================================================================
  logic                  grid_push_ready;
  logic [AXI_ADDR_W-1:0] grid_row_addr_r;
  logic [AXI_ADDR_W-1:0] grid_row_addr;
  logic [           4:0] grid_beat_r;
  logic                  grid_take;

  assign grid_row_addr = open_r ? grid_row_addr_r : grid_base_r[first_tag];
  assign o_grid_ready  = i_flush || (!flush_held_r && !grid_end_r && grid_push_ready);
  assign grid_take     = i_grid_valid && !flush && !grid_end_r && grid_push_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush || done) grid_beat_r <= '0;
    else if (grid_take) grid_beat_r <= grid_beat_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (first_beat) grid_row_addr_r <= grid_base_r[first_tag];
    if (grid_take && grid_beat_r == 5'h1F)
      grid_row_addr_r <= grid_row_addr + AXI_ADDR_W'(GRID_ROW_PITCH);
  end

  tdbs_dma_wbuf u_grid_buf (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (flush),
      .i_valid   (i_grid_valid && !grid_end_r && !flush),
      .o_ready   (grid_push_ready),
      .i_addr    (grid_row_addr + AXI_ADDR_W'({grid_beat_r[4], 8'd0})),
      .i_data    (i_grid.data),
      .i_strb    ('1),
      .i_last    (grid_beat_r[3:0] == 4'hF),
      .o_aw_valid(o_aw_valid[C_GRID]),
      .i_aw_ready(i_aw_ready[C_GRID]),
      .o_aw      (o_aw[C_GRID]),
      .o_w_valid (o_w_valid[C_GRID]),
      .i_w_ready (i_w_ready[C_GRID]),
      .o_w       (o_w[C_GRID]),
      .o_empty   (wbuf_empty[C_GRID])
  );

  // ===========================================================================
  // Target-list writer
  // ===========================================================================
  // An entry is held back one beat, because whether it closes its burst is
  // known only when the next entry or the end of the list arrives.
  logic                  held_r;
  logic                  held_final_r;
  logic [AXI_DATA_W-1:0] held_data_r;
  logic [AXI_ADDR_W-1:0] held_addr_r;
  logic                  held_boundary_r;
  logic [LIST_CAP_W-1:0] list_written_r;
  logic [          15:0] list_over_r;
  logic [LIST_CAP_W-1:0] list_cap;
  logic [AXI_ADDR_W-1:0] list_base;
  logic                  list_push_valid;
  logic                  list_push_ready;
  logic                  list_push_last;
  logic                  list_take;
  logic                  list_keep;
  logic                  list_release;

  assign list_cap  = list_cap_r[open_r?tag_r : first_tag];
  assign list_base = list_base_r[open_r?tag_r : first_tag];
  assign list_keep = i_list.entry && (list_written_r < list_cap);

  // A final held entry drains alone; otherwise it leaves when the next beat arrives
  logic list_closes;

  assign list_closes = list_keep || i_list.last;
  assign list_release    = held_r && (held_final_r ||
                                      (i_list_valid && !flush && !list_end_r && list_closes));
  assign list_push_valid = list_release;
  assign list_push_last = held_boundary_r || held_final_r || (i_list.last && !list_keep);

  always_comb begin
    if (i_flush) o_list_ready = 1'b1;
    else if (flush_held_r || list_end_r || held_final_r) o_list_ready = 1'b0;
    else if (list_closes) o_list_ready = !held_r || list_push_ready;
    else o_list_ready = 1'b1;
  end

  assign list_take = i_list_valid && o_list_ready && !flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush || done) begin
      held_r         <= 1'b0;
      held_final_r   <= 1'b0;
      list_written_r <= '0;
      list_over_r    <= '0;
    end else begin
      if (list_push_valid && list_push_ready) held_r <= 1'b0;
      if (list_take && list_keep) begin
        held_r         <= 1'b1;
        held_final_r   <= i_list.last;
        list_written_r <= list_written_r + 1'b1;
      end
      if (list_take && i_list.entry && !list_keep && (list_over_r != '1))
        list_over_r <= list_over_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (list_take && list_keep) begin
      held_data_r     <= i_list.data;
      held_addr_r     <= list_base + AXI_ADDR_W'({list_written_r, 4'd0});
      held_boundary_r <= (list_written_r[3:0] == 4'hF);
    end
  end

  tdbs_dma_wbuf u_list_buf (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (flush),
      .i_valid   (list_push_valid),
      .o_ready   (list_push_ready),
      .i_addr    (held_addr_r),
      .i_data    (held_data_r),
      .i_strb    ('1),
      .i_last    (list_push_last),
      .o_aw_valid(o_aw_valid[C_LIST]),
      .i_aw_ready(i_aw_ready[C_LIST]),
      .o_aw      (o_aw[C_LIST]),
      .o_w_valid (o_w_valid[C_LIST]),
      .i_w_ready (i_w_ready[C_LIST]),
      .o_w       (o_w[C_LIST]),
      .o_empty   (wbuf_empty[C_LIST])
  );

  // ===========================================================================
  // Completion
  // ===========================================================================
  logic img_ended_nxt;
  logic list_ended_nxt;

  assign img_ended_nxt = img_push_last_beat && (img_last_row_r || (!img_fill && i_img.last));
  assign list_ended_nxt = (list_take && i_list.last && !list_keep) ||
                          (held_final_r && list_push_valid && list_push_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush || done) begin
      open_r     <= 1'b0;
      img_end_r  <= 1'b0;
      grid_end_r <= 1'b0;
      list_end_r <= 1'b0;
      err_r      <= 1'b0;
    end else begin
      if (first_beat) open_r <= 1'b1;
      if (img_ended_nxt) img_end_r <= 1'b1;
      if (grid_take && i_grid.last) grid_end_r <= 1'b1;
      if (list_ended_nxt) list_end_r <= 1'b1;
      if ((|i_b_valid) && i_b_resp[1]) err_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (first_beat) tag_r <= first_tag;
  end

  for (genvar c = 0; c < 3; c++) begin : g_pending
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) pending_r[c] <= '0;
      else
        pending_r[c] <= pending_r[c] + CNT_W'(o_aw_valid[c] && i_aw_ready[c]) -
                           CNT_W'(i_b_valid[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_out_done_valid <= 1'b0;
    end else begin
      o_out_done_valid <= done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (done) begin
      o_out_done_tag <= tag_r;
      o_out_done_err <= err_r;
      o_list_count   <= list_written_r;
      o_list_over    <= list_over_r;
    end
  end

  assign o_idle = !open_r && drained;

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  a_img_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_img_valid && o_img_ready && !flush && open_r |-> i_img.tag == tag_r);
  a_grid_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_grid_valid && o_grid_ready && !flush && open_r |-> i_grid.tag == tag_r);
  a_list_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_list_valid && o_list_ready && !flush && open_r |-> i_list.tag == tag_r);
  a_pending_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (pending_r[0] <= CNT_W'(MAX_OUTSTANDING)) && (pending_r[1] <= CNT_W'(MAX_OUTSTANDING)) &&
                   (pending_r[2] <= CNT_W'(MAX_OUTSTANDING)));

  // Flush and the next frame
  a_held_takes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   flush_held_r && !i_flush |-> !o_img_ready && !o_grid_ready && !o_list_ready);
  a_idle_after_flush :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   flush ##1 !flush |-> !open_r && (&wbuf_empty) && (pending_r == '0));
  a_first_burst_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) first_beat |-> &wbuf_empty);
  a_idle_ends_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_idle |=> !flush_held_r);
`endif

endmodule
